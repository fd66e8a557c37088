// lsu_drain_test: +test=sdrain, element walks that start while the check walk's address
// generator drains a translation (doc/units/lsu.rst, "Element address generator": a stopped
// walker with a translation request in flight is busy until its response; a walk starts only
// while the walker is idle). Each access is a masked strided load or store (vm = 0, v0 all
// ones) at EEW 16, 32 or 64 whose element 0 is misaligned and whose element 1 is aligned on the
// next page: pass 1 of the check walk pauses at element 0 while the generator already requests
// the translation of element 1's page, pass 2 traps at element 0 and stops the walker with that
// request in flight (the MMU answers after 80 cycles). The host drops the misaligned access,
// flushes the younger entries and dispatches them again at once, so the next access reaches the
// resolution step while the walker still drains: its walk must wait for the drain and then run.
// The program ends only when the LSU reports o_idle with nothing outstanding; a walk lost while
// the walker drained never resolves, and the tight watchdog ends the test as failed.
class lsu_drain_test extends lsu_stride_test;
  localparam int unsigned REPEATS = 4;  // accesses per EEW and direction

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  virtual function void scenario(string name);
    super.scenario(name);
    cfg.p_filler = 0;
    cfg.ib_gap_pct = 0;
    cfg.cdly_min = 0;
    cfg.cdly_max = 2;
    // A slow MMU and a fast memory: the drain outlasts the host's flush and dispatch, and the
    // pause of pass 1 (older instructions retiring) ends before the translation response.
    cfg.x_ready_pct = 100;
    cfg.x_dly_min = 80;
    cfg.x_dly_max = 80;
    cfg.lat_min = 4;
    cfg.lat_max = 8;
    cfg.max_cycles = 40000;
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    int unsigned p = 2;
    plant_mask(0, 8'hFF);
    set_v0(s, 0);
    for (int unsigned k = 1; k < 4; k++) begin
      int unsigned eew = 1 << k;
      longint e = longint'(eew);
      for (int unsigned r = 0; r < 2 * REPEATS; r++) begin
        // Element 0 at offset 0x41 (misaligned), element 1 at 0x40 + 4096 + EEW (aligned, on
        // the next page); pages 2 to 29 in turn, so every access misses the walker's cache.
        sx(s, r[0], eew, 0, 8 + 8 * (r % 3), pg(p) + 'h41, 4096 + e - 1, 4);
        p = (p >= 28) ? 2 : p + 2;
      end
    end
    return s;
  endfunction

  virtual function void report();
    int unsigned want = 3 * 2 * REPEATS;
    if (env.ctx.n_elem_trap < want) begin
      tb_log::error($sformatf(
                    "only %0d of %0d strided accesses trapped at their misaligned element 0",
                    env.ctx.n_elem_trap,
                    want
                    ));
    end
  endfunction
endclass : lsu_drain_test
