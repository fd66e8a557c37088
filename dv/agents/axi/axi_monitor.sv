// axi_monitor: AXI4 protocol and attribute checks on what pip_top's master drives
// (AXI4 specification, sections A3.2 and A3.4; doc/integration.rst, "AXI4 attributes"):
// AR/AW/W payloads stable while valid waits for ready, and valid not withdrawn; INCR bursts
// of at most 16 beats that do not cross a 4 KiB boundary and whose size fits the bus;
// AxLOCK = 0, AxQOS = 0, AxPROT data and non-secure, AxCACHE from the page attributes;
// RREADY and BREADY always high; an ARID is not reused while a read of that ID is
// outstanding (each read-table entry owns one ID).
// Write responses: W beats belong to the AWs in order (a W beat may precede its AW) and a B
// response of ID x to the oldest outstanding write of ID x whose beats have all been sent
// (AXI4 specification, A5.3). Every errored response (SLVERR, DECERR) of a burst with a
// strobed byte is kept in werr, in arrival order, with the burst's byte range, its first
// strobed byte and its record (axi_wr_rec), for the scoreboard's bus-error check; a response of
// no outstanding write is an error. With keep_wfull set, the record of every write burst (its
// AW order number and its strobed byte addresses in W beat order) is also queued in wfull in AW
// order once its last W beat is sent, so that a listener can give each burst to the access that
// issued it (the scoreboard: stores in program order) and find it again at its response.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_monitor;
  localparam longint unsigned STRB = longint'(pip_pkg::AXI_STRB_W);
  typedef struct {
    logic [pip_pkg::AXI_ID_W-1:0] id;
    longint unsigned              lo;          // AWADDR
    longint unsigned              hi;          // last byte of the last beat
    longint unsigned              beat_addr;   // address of the next beat (aligned after beat 0)
    longint unsigned              nbytes;      // bytes per beat (AWSIZE)
    int unsigned                  beats_left;
    bit                           strb_any;
    longint unsigned              first_strb;  // address of the first strobed byte
    axi_wr_rec                    rec;
  } wr_burst_t;
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned first_strb;
    logic [1:0]      resp;
    longint unsigned cyc;         // clock cycle of the B handshake
    axi_wr_rec       rec;
  } werr_t;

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
  wr_burst_t wr_q[$];  // accepted AWs until their B response, in AW order
  logic [pip_pkg::AXI_STRB_W-1:0] w_early[$];  // strobes of W beats ahead of their AW
  werr_t werr[$];  // errored write responses with a strobed byte, in arrival order
  bit keep_wfull;  // queue the record of every burst in wfull (its listener pops them)
  axi_wr_rec wfull[$];  // bursts whose W beats are all sent, in AW order
  longint unsigned n_aw;  // AW handshakes since reset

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
    wr_q.delete();
    w_early.delete();
    werr.delete();
    wfull.delete();
    n_aw = 0;
  endfunction

  // W beat with strobes st into the oldest AW whose beats are not all sent; false if none.
  local function bit attach_w(logic [pip_pkg::AXI_STRB_W-1:0] st);
    foreach (wr_q[i]) begin
      if (wr_q[i].beats_left == 0) continue;
      if (!wr_q[i].strb_any && st != 0) begin
        int unsigned j = 0;
        while (!st[j]) j++;
        wr_q[i].strb_any   = 1;
        wr_q[i].first_strb = (wr_q[i].beat_addr & ~(STRB - 1)) + longint'(j);
      end
      if (keep_wfull) begin
        for (int j = 0; j < int'(STRB); j++) begin
          if (st[j]) begin
            wr_q[i].rec.strb_byte.push_back((wr_q[i].beat_addr & ~(STRB - 1)) + longint'(j));
          end
        end
      end
      wr_q[i].beat_addr = (wr_q[i].beat_addr & ~(wr_q[i].nbytes - 1)) + wr_q[i].nbytes;
      wr_q[i].beats_left--;
      if (wr_q[i].beats_left == 0 && keep_wfull) wfull.push_back(wr_q[i].rec);
      return 1;
    end
    return 0;
  endfunction

  local function void write_resp(logic [pip_pkg::AXI_ID_W-1:0] id, logic [1:0] resp);
    foreach (wr_q[i]) begin
      if (wr_q[i].id != id || wr_q[i].beats_left != 0) continue;
      if (resp != 2'b00 && wr_q[i].strb_any) begin
        werr_t r;
        r.lo         = wr_q[i].lo;
        r.hi         = wr_q[i].hi;
        r.first_strb = wr_q[i].first_strb;
        r.resp       = resp;
        r.cyc        = cvif.cycle;
        r.rec        = wr_q[i].rec;
        werr.push_back(r);
        tb_log::debug($sformatf(
                      "axi: B response %0d of ID %0d: write burst %0d (AW %h..%h)",
                      resp,
                      id,
                      wr_q[i].rec.n,
                      r.lo,
                      r.hi
                      ));
      end
      wr_q.delete(i);
      return;
    end
    tb_log::error($sformatf("axi: B response of ID %0d with no outstanding write of it", id));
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
      wr_burst_t b;
      check_addr("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock, vif.awcache,
                 vif.awprot, vif.awqos);
      b.id         = vif.awid;
      b.lo         = longint'(vif.awaddr);
      b.nbytes     = 64'd1 << vif.awsize;
      b.hi         = (b.lo & ~(b.nbytes - 1)) + (longint'(vif.awlen) + 1) * b.nbytes - 1;
      b.beat_addr  = b.lo;
      b.beats_left = int'(vif.awlen) + 1;
      b.strb_any   = 0;
      b.first_strb = 0;
      b.rec        = new();
      b.rec.n      = n_aw;
      b.rec.id     = b.id;
      b.rec.lo     = b.lo;
      b.rec.hi     = b.hi;
      n_aw++;
      wr_q.push_back(b);
      while (w_early.size() != 0 && attach_w(w_early[0])) void'(w_early.pop_front());
    end
    if (vif.wvalid && vif.wready) begin
      if (w_early.size() != 0 || !attach_w(vif.wstrb)) w_early.push_back(vif.wstrb);
    end
    if (vif.bvalid && vif.bready) write_resp(vif.bid, vif.bresp);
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
