// test_rand: constrained-random program (host_rand_seq) over random data, with the agents'
// knobs from the test list: latency and backpressure, error ranges, faults, remapping,
// flushes, quiesce (also raised on purpose in the cycle of an accepted dispatch, quiesce_disp,
// which must have happened that often), scalar ordering accesses and resets under traffic;
// with the cluster's knobs, ARITH1/ARITH2 instructions over FP special values in memory
// (p_fpdata) and scalar F/D/M requests on the scalar arithmetic port (w_sreq). Every check is
// the scoreboard's (reference model), the scalar port monitor's (reference model) and the
// agents' protocol checks. A requested instruction group that could not be generated (its
// class is not built) or scalar requests that never got a response fail the test: the check
// could not run.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_rand extends test_base;
  host_rand_seq seq;

  function new();
    super.new();
    name = "rand";
  endfunction

  virtual function string prepare();
    e.init_data();
    if (cfg.p_fpdata != 0) e.init_fp_data(cfg.p_fpdata);
    e.init_system();
    seq = new(cfg, e.hdec);
    if (seq.randomize() == 0) return "host_rand_seq: randomize() failed";
    e.host.load(seq);
    tb_log::info($sformatf("program: %0d items", seq.items.size()));
    for (int unsigned g = 0; g < host_rand_seq::NGRP; g++) begin
      if (seq.grp_w(g) != 0) begin
        tb_log::info($sformatf("program: %0d %s instructions", seq.n_grp[g], seq.grp_name(g)));
      end
    end
    if (seq.cluster_w() != 0) begin
      tb_log::info($sformatf(
                   "program: %0d with a reserved frm that must trap, %0d scalar requests",
                   seq.n_badfrm,
                   seq.n_sreq
                   ));
    end
    return "";
  endfunction

  virtual task body();
    for (int unsigned r = 0; r < cfg.resets; r++) begin
      e.wait_cycles(host_rand_seq::urange(200, 2000));
      for (int unsigned k = 0; k < 2000 && e.host.inflight() < 4; k++) e.wait_cycles(1);
      // With scalar arithmetic traffic, also wait for a request outstanding on that port.
      if (cfg.w_sreq != 0) begin
        for (int unsigned k = 0; k < 2000 && e.sreq_mon.outstanding() == 0; k++) e.wait_cycles(1);
      end
      e.request_reset(host_rand_seq::urange(2, 6));
      tb_log::info($sformatf("reset under traffic (%0d in flight)", e.host.inflight()));
      e.wait_cycles(8);
    end
    e.wait_idle();
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    if (seq.stalled) return "host_rand_seq stopped: no legal candidate for 2000 draws";
    for (int unsigned g = 0; g < host_rand_seq::NGRP; g++) begin
      if (seq.grp_w(g) != 0 && seq.n_grp[g] == 0) begin
        return
            $sformatf("no %s instruction could be generated (class not built?)", seq.grp_name(g));
      end
    end
    if (cfg.w_sreq != 0 && e.sreq_mon.n_rsp == 0) return "no scalar request was answered";
    if (cfg.quiesce_disp != 0) begin
      tb_log::info($sformatf(
                   {
                     "quiesce requests raised with a dispatch offer: %0d met an accepted ",
                     "dispatch, %0d did not"
                   },
                   e.host.n_q_meet,
                   e.host.n_q_miss
                   ));
      if (e.host.n_q_meet < cfg.quiesce_disp) begin
        return $sformatf(
            "%0d of %0d quiesce requests met an accepted dispatch",
            e.host.n_q_meet,
            cfg.quiesce_disp
        );
      end
    end
    if (cfg.w_sreq != 0 && cfg.resets != 0 && e.sreq_drv.n_lost == 0) begin
      return "no reset came with a scalar request outstanding";
    end
    return "";
  endfunction
endclass : test_rand
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
