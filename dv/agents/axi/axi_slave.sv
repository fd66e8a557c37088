// axi_slave: AXI4 slave agent with a sparse memory. Per-burst latency is random in
// [lat_min, lat_max] (fixed when equal) from the address handshake to the first read beat
// or to the write response (with b_after_wlast: from the cycle in which the write burst has
// its address and its last W beat, to the write response); a test may give write responses
// their own range (wlat_min, wlat_max; 0 in wlat_max: the common range). Bursts of different
// IDs return in random order (same ID in order), read beats of different IDs interleave when
// enabled; AR, AW and W ready are random (backpressure). Address ranges answer SLVERR or
// DECERR: an errored read beat (one that intersects a range) returns random data with the
// error response, an errored write byte is not written and the burst's response is the error.
// It checks what it receives: WSTRB inside the beat's byte lanes, WLAST on the last beat of
// its burst. W beats may precede their AW. step() is called once per cycle right after the
// rising edge.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_slave;
  localparam longint unsigned STRB = longint'(pip_pkg::AXI_STRB_W);

  virtual tb_axi_if vif;
  virtual tb_clk_if cvif;
  env_cfg           cfg;
  axi_mem           mem;
  axi_err_range     errs [$];

  axi_burst         rd   [$];  // accepted reads, in acceptance order
  axi_burst         wr   [$];  // accepted writes, in acceptance order, until their response
  typedef struct {
    logic [pip_cfg_pkg::AXI_DATA_W-1:0] data;
    logic [STRB-1:0]                    strb;
    bit                                 last;
  } wbeat_t;
  wbeat_t w_early[$];  // W beats ahead of their AW

  // Driven in the current cycle
  bit d_arready;
  bit d_awready;
  bit d_wready;
  bit d_rvalid;
  axi_burst d_rb;  // burst of the beat on R
  bit d_bvalid;
  axi_burst d_bb;

  // Statistics
  longint unsigned r_beats;
  longint unsigned w_beats;
  longint unsigned n_rd;
  longint unsigned n_wr;
  longint unsigned n_rerr;
  longint unsigned n_werr;
  longint unsigned n_b_reorder;  // write responses that overtook an older burst's response
  longint unsigned r_cycles[$];  // cycles with a read beat (for the benchmarks)
  bit record_r = 0;
  // Write response latency range, when wlat_max is not 0 (set by a test)
  int unsigned wlat_min = 0;
  int unsigned wlat_max = 0;

  function new(virtual tb_axi_if v, virtual tb_clk_if c, env_cfg cf, axi_mem m);
    vif  = v;
    cvif = c;
    cfg  = cf;
    mem  = m;
  endfunction

  function int unsigned rd_outstanding();
    return rd.size();
  endfunction

  function int unsigned wr_outstanding();
    return wr.size() + w_early.size();
  endfunction

  function logic [1:0] err_of(longint unsigned lo, longint unsigned hi);
    foreach (errs[i]) if (errs[i].lo <= hi && errs[i].hi >= lo) return errs[i].resp;
    return 2'b00;
  endfunction

  function void drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endfunction

  function void reset();
    rd.delete();
    wr.delete();
    w_early.delete();
    d_arready = 0;
    d_awready = 0;
    d_wready = 0;
    d_rvalid = 0;
    d_bvalid = 0;
    d_rb = null;
    d_bb = null;
    drive_idle();
  endfunction

  local function longint unsigned latency();
    return longint'(host_rand_seq::urange(cfg.lat_min, cfg.lat_max));
  endfunction

  local function longint unsigned wr_latency();
    if (wlat_max == 0) return latency();
    return longint'(host_rand_seq::urange(wlat_min, wlat_max));
  endfunction

  // Writes one W beat into burst b.
  local function void write_beat(axi_burst b, wbeat_t w, longint unsigned cyc);
    longint unsigned a = b.beat_addr(b.beat);
    longint unsigned nbytes = 64'd1 << b.size;
    longint unsigned lane_lo = a;
    longint unsigned lane_hi = (a & ~(nbytes - 1)) + nbytes - 1;
    longint unsigned base = a & ~longint'(STRB - 1);
    for (int j = 0; j < int'(STRB); j++) begin
      longint unsigned x = base + longint'(j);
      if (!w.strb[j]) continue;
      if (x < lane_lo || x > lane_hi) begin
        tb_log::error($sformatf(
                      "axi: WSTRB byte %0d outside beat %0d of write to %h size %0d",
                      j,
                      b.beat,
                      b.addr,
                      b.size
                      ));
        continue;
      end
      if (err_of(x, x) != 2'b00) begin
        if (b.resp == 2'b00) b.resp = err_of(x, x);
      end else begin
        mem.write8(x, w.data[8*j+:8]);
      end
    end
    if (w.last != (b.beat == b.len)) begin
      tb_log::error(
          $sformatf(
          "axi: WLAST %0d on beat %0d of a %0d-beat write to %h", w.last, b.beat, b.len + 1, b.addr
          ));
    end
    b.beat++;
    w_beats++;
    if (b.beat > b.len) begin
      b.data_done = 1;
      if (cfg.b_after_wlast) b.due = cyc + wr_latency();
      if (b.due < cyc + 1) b.due = cyc + 1;
    end
  endfunction

  local function void attach_early(longint unsigned cyc);
    foreach (wr[i]) begin
      while (!wr[i].data_done && w_early.size() != 0) begin
        write_beat(wr[i], w_early.pop_front(), cyc);
      end
    end
  endfunction

  // The burst whose read beat is offered next, or null.
  local function axi_burst pick_read(longint unsigned cyc);
    axi_burst cand[$];
    // A burst in progress continues unless beats may interleave.
    if (!cfg.interleave) begin
      foreach (rd[i]) if (rd[i].beat != 0) return rd[i];
    end
    foreach (rd[i]) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (rd[j].id == rd[i].id) older_same_id = 1;
      if (older_same_id || rd[i].due > cyc + 1) continue;
      cand.push_back(rd[i]);
      if (!cfg.reorder) break;
    end
    if (!cfg.reorder && rd.size() != 0 && cand.size() != 0 && cand[0] != rd[0]) return null;
    if (cand.size() == 0) return null;
    return cand[$urandom%cand.size()];
  endfunction

  local function axi_burst pick_write(longint unsigned cyc);
    axi_burst cand[$];
    foreach (wr[i]) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (wr[j].id == wr[i].id) older_same_id = 1;
      if (older_same_id || !wr[i].data_done || wr[i].due > cyc + 1) continue;
      cand.push_back(wr[i]);
      if (!cfg.reorder) break;
    end
    if (cand.size() == 0) return null;
    return cand[$urandom%cand.size()];
  endfunction

  function void step(longint unsigned cyc);
    if (!cvif.rst_n) begin
      reset();
      return;
    end
    // ---- handshakes of the cycle that ended
    if (vif.arvalid && d_arready) begin
      axi_burst b = new();
      b.id = vif.arid;
      b.addr = longint'(vif.araddr);
      b.len = int'(vif.arlen);
      b.size = int'(vif.arsize);
      b.accepted = cyc;
      b.due = cyc + latency();
      rd.push_back(b);
      n_rd++;
      tb_log::debug($sformatf("axi: AR id %0d addr %h len %0d size %0d", b.id, b.addr, b.len, b.size
                    ));
    end
    if (d_rvalid && vif.rready) begin
      d_rb.beat++;
      r_beats++;
      if (record_r) r_cycles.push_back(cyc);
      if (d_rb.beat > d_rb.len) begin
        foreach (rd[i]) begin
          if (rd[i] == d_rb) begin
            rd.delete(i);
            break;
          end
        end
      end
    end
    if (vif.awvalid && d_awready) begin
      axi_burst b = new();
      b.id = vif.awid;
      b.addr = longint'(vif.awaddr);
      b.len = int'(vif.awlen);
      b.size = int'(vif.awsize);
      b.accepted = cyc;
      b.due = cyc + wr_latency();
      b.resp = 2'b00;
      wr.push_back(b);
      n_wr++;
    end
    if (vif.wvalid && d_wready) begin
      wbeat_t w;
      w.data = vif.wdata;
      w.strb = vif.wstrb;
      w.last = vif.wlast;
      w_early.push_back(w);
    end
    attach_early(cyc);
    if (d_bvalid && vif.bready) begin
      if (d_bb.resp != 2'b00) n_werr++;
      foreach (wr[i]) begin
        if (wr[i] == d_bb) begin
          if (i != 0) n_b_reorder++;  // an older write burst is still waiting for its response
          wr.delete(i);
          break;
        end
      end
    end

    // ---- next cycle
    d_arready = ($urandom % 100) < cfg.ar_ready_pct;
    d_awready = ($urandom % 100) < cfg.aw_ready_pct;
    d_wready  = ($urandom % 100) < cfg.w_ready_pct;
    vif.arready <= d_arready;
    vif.awready <= d_awready;
    vif.wready  <= d_wready;

    if (!(d_rvalid && !vif.rready)) begin  // a stalled beat stays on R unchanged
      d_rb = pick_read(cyc);
      d_rvalid = d_rb != null;
      if (d_rvalid) begin
        longint unsigned a = d_rb.beat_addr(d_rb.beat);
        longint unsigned base = a & ~longint'(STRB - 1);
        logic [1:0] e = err_of(base, base + STRB - 1);
        logic [pip_cfg_pkg::AXI_DATA_W-1:0] data;
        for (int j = 0; j < int'(STRB); j++) begin
          data[8*j+:8] = (e != 2'b00) ? 8'($urandom) : mem.read8(base + longint'(j));
        end
        if (e != 2'b00) n_rerr++;
        tb_log::debug(
            $sformatf(
            "axi: R id %0d beat %0d addr %h resp %0d data %h", d_rb.id, d_rb.beat, a, e, data));
        vif.rid   <= d_rb.id;
        vif.rdata <= data;
        vif.rresp <= e;
        vif.rlast <= (d_rb.beat == d_rb.len);
      end
      vif.rvalid <= d_rvalid;
    end
    if (!(d_bvalid && !vif.bready)) begin
      d_bb = pick_write(cyc);
      d_bvalid = d_bb != null;
      if (d_bvalid) begin
        vif.bid   <= d_bb.id;
        vif.bresp <= d_bb.resp;
      end
      vif.bvalid <= d_bvalid;
    end
  endfunction
endclass : axi_slave
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
