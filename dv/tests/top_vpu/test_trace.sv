// test_trace: trace-driven host (use case 1): the committed vector instructions of a Spike
// run (+program=<name>, build/kernels/<config>/<name>.trace, produced by make traces) are
// dispatched with their traced operands and snapshots, the program's scalar stores are
// applied in program order through the ordering handshake, and the initial memory image is
// <name>.mem. The RTL is checked against the reference model (the model is checked against
// Spike on the same trace by the spike_model bench). Instructions whose class is not built in
// this release step resolve as illegal-instruction traps in the RTL and in the model alike;
// the host drops them, so later results can differ from Spike's but not from the model's.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_trace extends test_base;
  string         prog_name = "ldst_unit";
  host_trace_seq seq;

  function new();
    super.new();
    name = "trace";
  endfunction

  virtual function void configure();
    cfg.lat_min = 40;
    cfg.lat_max = 120;
    cfg.max_cycles = 2000000;
    void'($value$plusargs("program=%s", prog_name));
    cfg.trace = $sformatf("build/kernels/%s/%s", pip_cfg_pkg::CFG_NAME, prog_name);
  endfunction

  virtual function string prepare();
    string why;
    why = e.load_image({cfg.trace, ".mem"});
    if (why != "") return why;
    seq = new({cfg.trace, ".trace"});
    why = seq.load();
    if (why != "") return why;
    tb_log::info($sformatf(
                 "trace %s: %0d vector instructions, %0d scalar stores",
                 cfg.trace,
                 seq.n_vector,
                 seq.n_scalar
                 ));
    e.host.load(seq);
    return "";
  endfunction

  virtual function string check();
    if (e.host.n_commit == 0) return "no traced instruction was committed";
    tb_log::info($sformatf(
                 "trace: %0d committed, %0d dropped as not built", e.host.n_commit, e.host.n_illegal
                 ));
    return "";
  endfunction
endclass : test_trace
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
