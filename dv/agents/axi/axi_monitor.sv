// axi_monitor: AXI4 protocol and attribute checks on what pip_top's master drives
// (AXI4 specification, sections A3.2 and A3.4; doc/integration.rst, "AXI4 attributes"):
// AR/AW/W payloads stable while valid waits for ready, and valid not withdrawn; INCR bursts
// of at most 16 beats that do not cross a 4 KiB boundary and whose size fits the bus;
// AxLOCK = 0, AxQOS = 0, AxPROT data and non-secure, AxCACHE from the page attributes;
// RREADY and BREADY always high; an ARID is not reused while a read of that ID is
// outstanding (each read-table entry owns one ID).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_monitor;
  virtual tb_axi_if vif;
  virtual tb_clk_if cvif;
  xlate_table tbl;

  // Previous cycle
  bit p_arvalid;
  bit p_arready;
  logic [pip_pkg::AXI_ID_W+pip_pkg::AXI_ADDR_W+8+3+2+1+4+3+4-1:0] p_ar;
  bit p_awvalid;
  bit p_awready;
  logic [pip_pkg::AXI_ID_W+pip_pkg::AXI_ADDR_W+8+3+2+1+4+3+4-1:0] p_aw;
  bit p_wvalid;
  bit p_wready;
  logic [pip_cfg_pkg::AXI_DATA_W+pip_pkg::AXI_STRB_W:0] p_w;
  int unsigned rd_id_cnt[int unsigned];
  longint unsigned r_busy;

  function new(virtual tb_axi_if v, virtual tb_clk_if c, xlate_table t);
    vif  = v;
    cvif = c;
    tbl  = t;
  endfunction

  local function void check_addr(string ch, logic [pip_pkg::AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                 logic [2:0] size, logic [1:0] burst, bit lock, logic [3:0] cache,
                                 logic [2:0] prot, logic [3:0] qos);
    longint unsigned a = longint'(addr);
    longint unsigned nbytes = 64'd1 << size;
    longint unsigned last = (a & ~(nbytes - 1)) + longint'(len) * nbytes + nbytes - 1;
    logic [3:0] exp_cache;
    if (burst != 2'b01) tb_log::error($sformatf("axi: %s burst type %0d, not INCR", ch, burst));
    if (len > 15) tb_log::error($sformatf("axi: %s of %0d beats at %h", ch, len + 1, a));
    if (nbytes > longint'(pip_pkg::AXI_STRB_W))
      tb_log::error($sformatf("axi: %s size %0d", ch, size));
    if ((a >> 12) != (last >> 12)) begin
      tb_log::error($sformatf("axi: %s at %h of %0d beats crosses a 4 KiB boundary", ch, a, len + 1
                    ));
    end
    if (lock || qos != 0) tb_log::error($sformatf("axi: %s lock/qos not 0", ch));
    if (prot[1] != 1'b1 || prot[2] != 1'b0) begin
      tb_log::error($sformatf("axi: %s AxPROT %b (expected data, non-secure)", ch, prot));
    end
    if (tbl.axcache_of_ppn(a >> 12, exp_cache) && cache != exp_cache) begin
      tb_log::error($sformatf(
                    "axi: %s at %h AxCACHE %b, page attributes give %b", ch, a, cache, exp_cache));
    end
  endfunction

  function void reset();
    p_arvalid = 0;
    p_awvalid = 0;
    p_wvalid  = 0;
    rd_id_cnt.delete();
  endfunction

  function void sample ();
    logic [pip_pkg::AXI_ID_W+pip_pkg::AXI_ADDR_W+8+3+2+1+4+3+4-1:0] ar;
    logic [pip_pkg::AXI_ID_W+pip_pkg::AXI_ADDR_W+8+3+2+1+4+3+4-1:0] aw;
    logic [pip_cfg_pkg::AXI_DATA_W+pip_pkg::AXI_STRB_W:0] w;
    if (!cvif.rst_n) begin
      reset();
      return;
    end
    ar = {
      vif.arid,
      vif.araddr,
      vif.arlen,
      vif.arsize,
      vif.arburst,
      vif.arlock,
      vif.arcache,
      vif.arprot,
      vif.arqos
    };
    aw = {
      vif.awid,
      vif.awaddr,
      vif.awlen,
      vif.awsize,
      vif.awburst,
      vif.awlock,
      vif.awcache,
      vif.awprot,
      vif.awqos
    };
    w = {vif.wdata, vif.wstrb, vif.wlast};
    if (p_arvalid && !p_arready && (!vif.arvalid || ar != p_ar)) begin
      tb_log::error("axi: AR withdrawn or changed before ARREADY");
    end
    if (p_awvalid && !p_awready && (!vif.awvalid || aw != p_aw)) begin
      tb_log::error("axi: AW withdrawn or changed before AWREADY");
    end
    if (p_wvalid && !p_wready && (!vif.wvalid || w != p_w)) begin
      tb_log::error("axi: W withdrawn or changed before WREADY");
    end
    if (vif.arvalid && vif.arready) begin
      int unsigned id = int'(vif.arid);
      check_addr("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock, vif.arcache,
                 vif.arprot, vif.arqos);
      if (rd_id_cnt.exists(id) && rd_id_cnt[id] != 0) begin
        tb_log::error($sformatf("axi: ARID %0d reused while a read of that ID is outstanding", id));
      end
      rd_id_cnt[id] = rd_id_cnt.exists(id) ? rd_id_cnt[id] + 1 : 1;
    end
    if (vif.awvalid && vif.awready) begin
      check_addr("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock, vif.awcache,
                 vif.awprot, vif.awqos);
    end
    if (vif.rvalid && vif.rready) begin
      int unsigned id = int'(vif.rid);
      r_busy++;
      if (vif.rlast && rd_id_cnt.exists(id) && rd_id_cnt[id] != 0) rd_id_cnt[id]--;
    end
    if (!vif.rready) tb_log::error("axi: RREADY low (it must be always high)");
    if (!vif.bready) tb_log::error("axi: BREADY low (it must be always high)");
    p_arvalid = vif.arvalid;
    p_arready = vif.arready;
    p_ar = ar;
    p_awvalid = vif.awvalid;
    p_awready = vif.awready;
    p_aw = aw;
    p_wvalid = vif.wvalid;
    p_wready = vif.wready;
    p_w = w;
  endfunction
endclass : axi_monitor
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
