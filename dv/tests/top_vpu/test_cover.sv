// test_cover: stimulus for the test plan's cover points that random programs reach only by
// chance. Three phases, each checked as everywhere (scoreboard and scalar port monitor
// against the reference model):
// - host_cover_seq: every VALU and shared-cluster (ARITH1, ARITH2) table row in each form at
//   every legal (SEW, LMUL) pair, masked and unmasked, with and without vstart != 0;
// - the scalar arithmetic port: every operation of pip_sop_e in both formats (the M
//   operations have none) and every rounding mode RNE..RMM, operands from host_sreq_gen;
// - a random program of indexed, strided and fault-only-first accesses and permute
//   instructions with vstart != 0 in p_vstart percent of them (default 40).
// The test fails when a phase produced nothing (its check could not run).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_cover extends test_base;
  localparam int unsigned N_SOP = 29;  // pip_sop_e values
  localparam int unsigned N_RM = 5;  // RNE, RTZ, RDN, RUP, RMM

  host_cover_seq seq;
  int unsigned   n_sreq;
  int unsigned   n_rand;

  function new();
    super.new();
    name = "cover";
  endfunction

  virtual function void configure();
    cfg.n_insns   = 0;
    cfg.postamble = 0;
    cfg.preamble  = 1;
    cfg.p_fpdata  = 30;
    cfg.p_vstart  = 40;
    cfg.lat_min   = 20;
    cfg.lat_max   = 60;
  endfunction

  virtual function string prepare();
    e.init_data();
    if (cfg.p_fpdata != 0) e.init_fp_data(cfg.p_fpdata);
    e.init_system();
    seq = new(cfg, e.hdec);
    if (seq.randomize() == 0) return "host_cover_seq: randomize() failed";
    return "";
  endfunction

  task automatic scalar_walk();
    int unsigned k;
    for (int unsigned op = 0; op < N_SOP; op++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        for (int unsigned rm = 0; rm < N_RM; rm++) begin
          host_sreq_item it = e.sreq_drv.gen.make(pip_pkg::pip_sop_e'(op), d[0]);
          it.req.rm = 3'(rm);
          e.sreq_drv.push(it);
          n_sreq++;
        end
      end
      // A few at a time, as a host's issue stage would hold them
      for (k = 0; k < 5000; k++) begin
        e.wait_cycles(1);
        if (e.sreq_drv.idle() && e.sreq_mon.outstanding() == 0) break;
      end
      if (k == 5000) tb_log::error($sformatf("scalar operation %0d: not answered", op));
    end
  endtask

  task automatic random_phase();
    host_rand_seq s;
    e.cfg.n_insns   = 300;
    e.cfg.postamble = 1;
    e.cfg.w_valu    = 10;
    e.cfg.w_load    = 5;
    e.cfg.w_store   = 5;
    e.cfg.w_index   = 25;
    e.cfg.w_stride  = 15;
    e.cfg.w_fof     = 10;
    e.cfg.w_perm    = 30;
    s               = new(e.cfg, e.hdec);
    if (s.randomize() == 0) begin
      tb_log::error("host_rand_seq: randomize() failed (random phase)");
      return;
    end
    n_rand = s.items.size();
    e.host.load(s);
    e.wait_idle();
  endtask

  virtual task body();
    e.host.load(seq);
    e.wait_idle();
    scalar_walk();
    random_phase();
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    if (seq.n_valu == 0 || seq.n_cluster == 0) return "the table walk generated nothing";
    if (e.sreq_mon.n_rsp < n_sreq) begin
      return $sformatf("%0d of %0d scalar requests answered", e.sreq_mon.n_rsp, n_sreq);
    end
    if (n_rand == 0) return "the random phase generated nothing";
    tb_log::info($sformatf(
                 "cover: %0d walk items, %0d scalar requests, %0d random items",
                 seq.items.size(),
                 n_sreq,
                 n_rand
                 ));
    return "";
  endfunction
endclass : test_cover
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
