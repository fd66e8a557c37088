// lsu_test: the constrained-random tests of the LSU bench. +test=<name> sets the knobs of one
// scenario (below), then any knob can be overridden on the command line. Every test runs a
// random program of vle/vse 8..64, vlm/vsm and whole-register loads and stores (masked and
// unmasked, random vl, vstart and policies, page-crossing and optionally misaligned bases)
// from host_rand_seq, through all the bench's checks, and ends with the memory image
// compared with the reference model.
//   unit       AXI latency 40..200 and ID reordering, light responder hold-offs
//   policies   mostly masked, frequent vstart and vtype changes
//   backpres   random ready on AR/AW/W and the MMU; heavy hazard, VRF, writeback hold-offs
//   buserr     SLVERR/DECERR ranges on whole beats
//   xfault     page and access faults on random pages, slow MMU, precise partial traps
//   misalign   misaligned base addresses
//   flush      random flushes of speculative entries with reads in flight (slow commits)
//   order      two data pages: overlapping loads and stores, load-after-store and back
//   device     device (not idempotent) and non-cacheable pages
//   remap      random virtual-to-physical page permutation
//   ordhs      scalar accesses through the ordering handshake, some withdrawn
//   reset      reset asserted twice under traffic, a new program after each
//   mixed      everything at once
class lsu_test;
  lsu_cfg             cfg;
  lsu_env             env;
  virtual lsu_if      vif;
  virtual tb_clk_if   cvif;
  virtual tb_axi_if   avif;
  virtual tb_xlate_if xvif;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    vif  = v;
    cvif = c;
    avif = a;
    xvif = x;
    cfg  = new();
  endfunction

  // Knobs shared by every test: the program holds memory instructions only.
  virtual function void defaults();
    cfg.n_insns = 160;
    cfg.w_valu = 0;
    cfg.w_illegal = 0;
    cfg.w_load = 15;
    cfg.w_store = 12;
    cfg.w_mask_ldst = 4;
    cfg.w_whole = 5;
    cfg.w_scalar = 0;
    cfg.p_misalign = 0;
    cfg.data_pages = 8;
    cfg.max_cycles = 300000;
    cfg.hz_hold_pct = 10;
    cfg.rgnt_pct = 80;
    cfg.wb_pop_pct = 85;
    cfg.credit_dly_max = 2;
  endfunction

  virtual function void scenario(string name);
    case (name)
      "unit": ;
      "policies": begin
        cfg.p_masked   = 70;
        cfg.p_vstart   = 40;
        cfg.p_newvtype = 60;
      end
      "backpres": begin
        cfg.ar_ready_pct = 35;
        cfg.aw_ready_pct = 35;
        cfg.w_ready_pct = 40;
        cfg.x_ready_pct = 50;
        cfg.hz_hold_pct = 40;
        cfg.rgnt_pct = 40;
        cfg.wb_pop_pct = 40;
        cfg.credit_dly_max = 6;
        cfg.iss_gap_pct = 30;
        cfg.ib_gap_pct = 30;
        cfg.interleave = 1;
      end
      "buserr": cfg.err_ranges = 14;
      "xfault": begin
        cfg.fault_pages = 4;
        cfg.p_cross = 40;
        cfg.x_dly_min = 1;
        cfg.x_dly_max = 12;
        cfg.x_ready_pct = 60;
      end
      "misalign": cfg.p_misalign = 25;
      "flush": begin
        cfg.flush_pm = 25;
        cfg.flush_disp_pm = 4;
        cfg.cdly_min = 0;
        cfg.cdly_max = 70;
      end
      "order": begin
        cfg.data_pages = 2;
        cfg.w_load = 20;
        cfg.w_store = 20;
        cfg.p_cross = 35;
        cfg.lat_min = 20;
        cfg.lat_max = 120;
      end
      "device": begin
        cfg.device_pages = 4;
        cfg.cacheable = 0;
      end
      "remap": cfg.remap = 1;
      "ordhs": begin
        cfg.w_scalar = 10;
        cfg.ord_withdraw_pct = 3;
      end
      "reset": begin
        cfg.resets = 2;
        cfg.reset_at_min = 400;
        cfg.reset_at_max = 2500;
      end
      "mixed": begin
        cfg.n_insns = 220;
        cfg.p_masked = 50;
        cfg.p_vstart = 25;
        cfg.p_misalign = 5;
        cfg.err_ranges = 6;
        cfg.fault_pages = 2;
        cfg.device_pages = 2;
        cfg.remap = 1;
        cfg.flush_pm = 10;
        cfg.flush_disp_pm = 2;
        cfg.cdly_max = 30;
        cfg.w_scalar = 5;
        cfg.ar_ready_pct = 70;
        cfg.aw_ready_pct = 70;
        cfg.w_ready_pct = 70;
        cfg.x_ready_pct = 70;
        cfg.hz_hold_pct = 20;
        cfg.rgnt_pct = 60;
        cfg.wb_pop_pct = 60;
        cfg.credit_dly_max = 4;
        cfg.interleave = 1;
      end
      default: tb_log::finish($sformatf("unknown +test=%s", name));
    endcase
  endfunction

  virtual function host_seq make_program();
    return env.rand_program();
  endfunction

  virtual function void report();
  endfunction

  // A test that exists for a stimulus fails when that stimulus did not occur.
  protected function void need(bit ok, string what);
    if (!ok) tb_log::error($sformatf("%s: the stimulus of this test did not occur", what));
  endfunction

  task run();
    string   why;
    host_seq prog;
    void'($value$plusargs("test=%s", cfg.test));
    defaults();
    scenario(cfg.test);
    cfg.apply_plusargs();
    process::self().srandom(cfg.seed);
    env = new(cfg, vif, cvif, avif, xvif);
    why = env.build();
    if (why != "") tb_log::finish(why);
    tb_log::info($sformatf("test %s, seed %0d, %s", cfg.test, cfg.seed, pip_cfg_pkg::CFG_NAME));
    prog = make_program();
    env.run(prog);
    env.final_checks();
    report();
    tb_log::finish();
  endtask
endclass : lsu_test
