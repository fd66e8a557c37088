// test_bench_bank: VRF bank conflicts of three-operand streams that start in the same bank
// (architecture, section 5: the operand streams skew themselves by a cycle each at their
// start and then run conflict-free). Two phases at Edge-DSP, each N back-to-back vmacc.vv
// (ARITH1) or vfmacc.vv (ARITH2) at SEW 32, LMUL 4, operands resident, with vs2, vs1 and vd
// all starting in bank 0 (test_bench::add_stream). Figures per phase:
// - bank-conflict cycles per EG micro-op: the control block's BANK_CONFLICTS counter (read
//   requests that lost only to a bank conflict) over the phase, read through APB before and
//   after, divided by the phase's EG micro-ops; target: the start-up skew only, over the
//   phase's micro-ops. The VRF specification ("Requester queues") derives it: S operand
//   streams that start in the same bank from idle lose S - 1 requests in their first cycle,
//   S - 2 in the next, and so on, S (S - 1) / 2 in all, and then run conflict-free, across
//   instruction boundaries too, as long as each operand queue holds VRF_RD_LAT + 2 + (S - 1)
//   entries (pip_seq's OPQ_DEPTH = VRF_RD_LAT + 4 covers S = 3). With S = 3 (vs2, vs1, vd):
//   3 lost requests per phase;
// - EG micro-ops per cycle in steady state (VRF writes from instruction SKIP to N - SKIP -
//   1); target 1.0 (no bubble between instructions in a channel, architecture section 4).
// The counter is also checked against an independent count from the VRF read-request probe:
// requests not granted in a cycle in which a request to the same bank was granted. With one
// stream running, no request loses a read port to another requester, so the two counts must
// be equal.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_bench_bank extends test_bench;
  localparam int unsigned N = 48;
  localparam int unsigned SKIP = 8;
  localparam logic [11:0] A_BANK_CONFLICTS = 12'h140;  // register map, "Summary"
  localparam int unsigned STREAMS = 3;  // vs2, vs1 and vd of vmacc.vv / vfmacc.vv
  localparam int unsigned START_SKEW_LOST = STREAMS * (STREAMS - 1) / 2;

  function new();
    super.new();
    name = "bench_bank";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  task automatic rd32(logic [11:0] a, output logic [31:0] d);
    apb_item it = new();
    it.write = 0;
    it.addr  = a;
    it.strb  = 4'hF;
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    if (it.slverr) tb_log::error($sformatf("APB read of %h: PSLVERR", a));
    d = it.rdata;
  endtask

  // 64-bit counter: the low half captures, the high half reads the capture.
  task automatic rd64(logic [11:0] a, output longint unsigned v);
    logic [31:0] lo;
    logic [31:0] hi;
    rd32(a, lo);
    rd32(a + 12'd4, hi);
    v = {hi, lo};
  endtask

  task automatic phase(string what, logic [5:0] f6, logic [2:0] f3);
    host_seq s = new();
    sb_ent v[$];
    longint unsigned c0;
    longint unsigned c1;
    longint unsigned p0;
    longint unsigned t0;
    longint unsigned t1;
    int unsigned n_eg;
    int unsigned n_uop = 0;
    rd64(A_BANK_CONFLICTS, c0);
    p0 = e.probe_mon.bank_lost(0, pip_pkg::NRQ - 1);
    add_stream(s, what, f6, f3, N);
    e.host.load(s);
    e.wait_idle();
    rd64(A_BANK_CONFLICTS, c1);
    take_done(N, v);
    if (v.size() != N) begin
      fails = {
        fails,
        (fails == "") ? "" : "; ",
        $sformatf("%s: %0d of %0d records (class not built?)", what, v.size(), N)
      };
      return;
    end
    foreach (v[i]) n_uop += v[i].wr_cyc.size();
    n_eg = steady(v, SKIP, t0, t1);
    tb_log::info($sformatf(
                 {
                   "%s: %0d micro-ops, BANK_CONFLICTS +%0d, probe: %0d requests lost to a ",
                   "same-bank grant"
                 },
                 what,
                 n_uop,
                 c1 - c0,
                 e.probe_mon.bank_lost(
                     0, pip_pkg::NRQ - 1
                 ) - p0
                 ));
    if (c1 - c0 != e.probe_mon.bank_lost(0, pip_pkg::NRQ - 1) - p0) begin
      tb_log::error($sformatf(
                    "%s: BANK_CONFLICTS counted %0d, the read-request probe %0d",
                    what,
                    c1 - c0,
                    e.probe_mon.bank_lost(
                        0, pip_pkg::NRQ - 1
                    ) - p0
                    ));
    end
    figure({"bank_", what, "_conflict_cycles_per_uop"}, real'(c1 - c0) / real'(n_uop),
           real'(START_SKEW_LOST) / real'(n_uop), 0);
    figure({"bank_", what, "_eg_uops_per_cycle"}, real'(n_eg) / real'(t1 - t0 + 1), 1.0, 1);
  endtask

  virtual task body();
    load_registers();
    e.sb.keep_done = 1;
    phase("vmacc", 6'b101101, pip_isa_pkg::F3_OPMVV);
    phase("vfmacc", 6'b101100, pip_isa_pkg::F3_OPFVV);
  endtask
endclass : test_bench_bank
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
