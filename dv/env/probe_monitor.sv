// probe_monitor: samples the probes bound into pip_top (writeback, VRF controller, control
// block) once per cycle and reports allocations, VRF writes, bus-error events and the operand
// read requests of every VRF read requester to the scoreboard, which attributes them to
// instructions. It also counts, per VRF read requester, the cycles in which its request was
// not granted while a request to the same bank (word mod 4) was (bank conflicts, for the
// benchmarks).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class probe_monitor;
  virtual tb_wb_probe_if wvif;
  virtual tb_vrf_probe_if rvif;
  virtual tb_clk_if cvif;
  virtual tb_bus_probe_if bvif;
  scoreboard sb;
  longint unsigned n_wr;  // VRF words written
  longint unsigned n_cycles;  // cycles out of reset
  longint unsigned n_bank_lost[pip_pkg::NRQ];  // requests lost to a same-bank grant
  // LSU index read requests: cycle and word of each new request (a request held until its
  // grant counts once)
  longint unsigned ix_rd_cyc[$];
  int ix_rd_word[$];
  bit ix_held;
  bit record_ix;  // set by a benchmark that needs them

  function new(virtual tb_wb_probe_if w, virtual tb_vrf_probe_if r, virtual tb_bus_probe_if b,
               virtual tb_clk_if c, scoreboard s);
    wvif = w;
    rvif = r;
    bvif = b;
    cvif = c;
    sb   = s;
  endfunction

  function void sample ();
    if (!cvif.rst_n) return;
    n_cycles++;
    if (wvif.alloc.valid) sb.on_alloc(wvif.alloc);
    if (bvif.buserr.valid) sb.on_buserr(bvif.buserr);
    sb.bus_tick();
    for (int c = 0; c < pip_pkg::NWCH; c++) begin
      if (wvif.vrf_wr[c].valid) begin
        n_wr++;
        sb.on_write(wvif.vrf_wr[c], wvif.wprog[c]);
      end
    end
    // The index reads of the LSU name no scoreboard entry (their sb_id is the scoreboard head,
    // an age for the arbiter only): they are kept by word instead.
    for (int r = 0; r < pip_pkg::NRQ; r++) if (r != pip_pkg::RQ_LSU_IX) sb.on_rreq(rvif.rreq[r]);
    if (record_ix && rvif.rreq[pip_pkg::RQ_LSU_IX].valid && !ix_held) begin
      ix_rd_cyc.push_back(sb.cyc);
      ix_rd_word.push_back(int'(rvif.rreq[pip_pkg::RQ_LSU_IX].word));
    end
    ix_held = rvif.rreq[pip_pkg::RQ_LSU_IX].valid && !rvif.rgnt[pip_pkg::RQ_LSU_IX];
    for (int r = 0; r < pip_pkg::NRQ; r++) begin
      if (!rvif.rreq[r].valid || rvif.rgnt[r]) continue;
      for (int g = 0; g < pip_pkg::NRQ; g++) begin
        if (rvif.rreq[g].valid && rvif.rgnt[g] &&
            rvif.rreq[g].word[pip_pkg::BANK_W-1:0] == rvif.rreq[r].word[pip_pkg::BANK_W-1:0]) begin
          n_bank_lost[r]++;
          break;
        end
      end
    end
  endfunction

  // First LSU index read request of word w in or after cycle c, or -1.
  function longint first_ix_read(int w, longint unsigned c);
    foreach (ix_rd_cyc[i])
    if (ix_rd_cyc[i] >= c && ix_rd_word[i] == w) return longint'(ix_rd_cyc[i]);
    return -1;
  endfunction

  function longint unsigned bank_lost(int unsigned rq_lo, int unsigned rq_hi);
    longint unsigned n = 0;
    for (int unsigned r = rq_lo; r <= rq_hi; r++) n += n_bank_lost[r];
    return n;
  endfunction
endclass : probe_monitor
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
