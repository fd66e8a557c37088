// test_lsu_idle: memory idle and quiesce after a masked strided segment store without an active
// segment (host interface, "Memory idle", "Quiesce"; LSU specification, "Strided and indexed
// segments", "Idle and reset"). After reset (v0 = 0), dispatched back to back and committed as
// soon as resolved, with memory latencies of 2 to 30 cycles:
//   vssseg8e64.v v1, (a0), a1, v0.t   e64 m1 vl 2, a1 = 0x100 (both segments inactive)
//   vlseg2e32ff.v v5, (a0), v0.t      e16 mf2 vl 2, vstart 2
//   vluxei16.v v22, (a0), v26, v0.t   e16 m2 vl 16
//   vle64.v v24, (a0), v0.t           e16 m2 vl 16
//   vle32ff.v v25, (a0)               e32 mf2 vl 2
//   vsm.v v2, (a0)                    e8 mf2 vl 3
//   vlse8.v v23, (a0), a1             e8 mf2 vl 3, a1 = -2
//   vle64ff.v v20, (a0)               e8 mf2 vl 3, elements 1 and 2 on the next page
// with one a0 for all but the last (+same_base=1, the default; 0 gives each its own range),
// after 0 .. 7 unit-stride loads that shift the LSU queue entries the round takes. Every
// address but the page-crossing one lies OFFS[i] bytes past a 32-byte boundary (0, 8, 16 and
// 24: every 8-byte offset within a data beat of either configuration, so the inactive
// segments' pieces start at each position within a beat and span a varying number of beats);
// RUNS rounds per offset, the program once in all but the last and COPIES times back to back
// in the last (+copies=n: n times in every round). A later copy's store can hide a stray
// element record of the one before, so the single copy is the sharper check.
// Each round must end (everything completed, no transaction outstanding); then, with nothing
// outstanding on any port, o_mem_idle must rise within IDLE_BOUND cycles (the specification
// gives its earliest cycle, one after the last transaction; the bound is this test's liveness
// limit), and a quiesce request raised then must be acknowledged within IDLE_BOUND cycles (the
// IB is empty, nothing executes, the LSU holds nothing). The rounds run on four regions in
// turn; a round that fails is reported and the VPU reset before the next one. Every result is
// also checked by the scoreboard (reference model). The test prints, per offset, the rounds
// with any error (their own or the scoreboard's).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_idle extends test_lsu_dir;
  localparam int unsigned NOFFS = 4;
  localparam int unsigned RUNS = 4;
  localparam int unsigned ROUNDS = NOFFS * RUNS;
  localparam int unsigned COPIES = 3;
  localparam int unsigned IDLE_BOUND = 64;
  localparam longint unsigned OFFS[NOFFS] = '{0, 8, 16, 24};

  bit          same_base            = 1;
  int unsigned copies               = 0;
  int unsigned n_idle_fail;
  int unsigned n_q_fail;

  // rounds with any error, per offset
  int unsigned n_bad_round [NOFFS];

  function new();
    super.new();
    name = "lsu_idle";
  endfunction

  // The round's program on the 16 KiB from the page of b, at b's offset within its page but
  // for the page-crossing load.
  // Address of an instruction of a round at offset o of its region b; with same_base every
  // instruction of the round but the page-crossing one uses the same address (their accesses
  // overlap, so they wait for each other as the ordering rules require).
  function longint unsigned ad(longint unsigned b, longint unsigned o);
    return same_base ? b + 'h400 : b + o;
  endfunction

  function void add_round(host_seq s, longint unsigned b);
    longint unsigned pg = b & ~64'hFFF;
    void'(mem_op(
        s,
        "vssseg8e64.v",
        elem_insn(
            1, pip_isa_pkg::MOP_STRIDED, 0, 8, 8, 1
        ),
        ad(
            b, 'h200
        ),
        8,
        0,
        2,
        'h100
    ));
    void'(mem_op(
        s,
        "vlseg2e32ff.v",
        unit_insn(
            0, pip_isa_pkg::UMOP_FOF, 0, 2, 4, 5
        ),
        ad(
            b, 'h400
        ),
        2,
        -1,
        2,
        0,
        2
    ));
    void'(mem_op(
        s,
        "vluxei16.v",
        elem_insn(
            0, pip_isa_pkg::MOP_IDX_UNORD, 0, 1, 2, 22, 26
        ),
        ad(
            b, 'h800
        ),
        2,
        1,
        16
    ));
    void'(mem_op(
        s, "vle64.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 0, 1, 8, 24), ad(b, 'h1000), 2, 1, 16
    ));
    void'(mem_op(
        s, "vle32ff.v", unit_insn(0, pip_isa_pkg::UMOP_FOF, 1, 1, 4, 25), ad(b, 'h1400), 4, -1, 2
    ));
    void'(mem_op(
        s, "vsm.v", unit_insn(1, pip_isa_pkg::UMOP_MASK, 1, 1, 1, 2), ad(b, 'h1800), 1, -1, 3
    ));
    void'(mem_op(
        s,
        "vlse8.v",
        elem_insn(
            0, pip_isa_pkg::MOP_STRIDED, 1, 1, 1, 23
        ),
        ad(
            b, 'h1A00
        ),
        1,
        -1,
        3,
        -2
    ));
    void'(mem_op(
        s, "vle64ff.v", unit_insn(0, pip_isa_pkg::UMOP_FOF, 1, 1, 8, 20), pg + 'h3000 - 8, 1, -1, 3
    ));
  endfunction

  virtual function string prepare();
    void'($value$plusargs("same_base=%d", same_base));
    void'($value$plusargs("copies=%d", copies));
    e.init_data();
    return "";
  endfunction

  // Cycles until o_mem_idle is high (IDLE_BOUND + 1 if it stays low).
  task automatic wait_mem_idle(output int unsigned n);
    n = 0;
    while (!e.hvif.mem_idle && n <= IDLE_BOUND) begin
      e.wait_cycles(1);
      n++;
    end
  endtask

  // A quiesce request until its acknowledge (at most IDLE_BOUND cycles), then released; the
  // cycles to the acknowledge (IDLE_BOUND + 1 without one).
  task automatic quiesce(output int unsigned n);
    e.host.d_quiesce = 1;
    e.host.quiesce_until = '1;
    n = 0;
    while (!e.hvif.quiesce_ack && n <= IDLE_BOUND) begin
      e.wait_cycles(1);
      n++;
    end
    e.host.quiesce_until = 0;
    e.wait_cycles(4);
  endtask

  virtual task body();
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      bit ok;
      int unsigned n_idle;
      int unsigned n_ack;
      int unsigned oi = r / RUNS;
      int unsigned err0 = tb_log::errors;
      string what = $sformatf("round %0d (offset %0d)", r, OFFS[oi]);
      host_seq s = new();
      int unsigned slot = r % 4;
      longint unsigned b = cfg.data_base + 64'h4000 * longint'(slot);
      int unsigned nc = (copies != 0) ? copies : (r % RUNS == RUNS - 1) ? COPIES : 1;
      lead(s, (r * 3) % 8, b + 'h3800);
      for (int unsigned c = 0; c < nc; c++) add_round(s, b + OFFS[oi]);
      run_case(what, s, 20000, ok);
      if (!ok) begin
        n_bad_round[oi]++;
        continue;
      end
      wait_mem_idle(n_idle);
      if (n_idle > IDLE_BOUND) begin
        n_idle_fail++;
        tb_log::error($sformatf(
                      "%s: every instruction completed and nothing is outstanding, %s %0d cycles",
                      what,
                      "but o_mem_idle stays low for",
                      IDLE_BOUND
                      ));
      end
      quiesce(n_ack);
      if (n_ack > IDLE_BOUND) begin
        n_q_fail++;
        tb_log::error($sformatf(
                      "%s: quiesce request not acknowledged within %0d cycles (IB empty, %s)",
                      what,
                      IDLE_BOUND,
                      "nothing executing, nothing outstanding"
                      ));
      end
      tb_log::info(
          $sformatf(
          "%s: o_mem_idle after %0d cycles, quiesce acknowledged after %0d", what, n_idle, n_ack));
      if (n_idle > IDLE_BOUND || n_ack > IDLE_BOUND) recover();
      e.wait_cycles(1);
      if (tb_log::errors != err0) n_bad_round[oi]++;
    end
    e.wait_idle();
    foreach (OFFS[i]) begin
      tb_log::info(
          $sformatf(
          "lsu_idle: offset %0d: %0d of %0d rounds with errors", OFFS[i], n_bad_round[i], RUNS));
    end
  endtask

  virtual function string check();
    string why = sweep_result("lsu_idle");
    if (why == "" && n_idle_fail + n_q_fail != 0) begin
      why = $sformatf(
          "o_mem_idle stayed low in %0d and the quiesce acknowledge did not come in %0d of %0d %s",
          n_idle_fail,
          n_q_fail,
          ROUNDS,
          "rounds"
      );
    end
    return why;
  endfunction
endclass : test_lsu_idle
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
