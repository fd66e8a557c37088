// test_rand: constrained-random program (host_rand_seq) over random data, with the agents'
// knobs from the test list: latency and backpressure, error ranges, faults, remapping,
// flushes, quiesce, scalar ordering accesses and resets under traffic. Every check is the
// scoreboard's (reference model) and the agents' protocol checks.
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
    e.init_system();
    seq = new(cfg, e.hdec);
    if (seq.randomize() == 0) return "host_rand_seq: randomize() failed";
    e.host.load(seq);
    tb_log::info($sformatf("program: %0d items", seq.items.size()));
    return "";
  endfunction

  virtual task body();
    for (int unsigned r = 0; r < cfg.resets; r++) begin
      e.wait_cycles(host_rand_seq::urange(200, 2000));
      for (int unsigned k = 0; k < 2000 && e.host.inflight() < 4; k++) e.wait_cycles(1);
      e.request_reset(host_rand_seq::urange(2, 6));
      tb_log::info($sformatf("reset under traffic (%0d in flight)", e.host.inflight()));
      e.wait_cycles(8);
    end
    e.wait_idle();
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    return "";
  endfunction
endclass : test_rand
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
