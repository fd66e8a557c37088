// test_clkgate: the lane and cluster-unit clock gates, written from the control block's
// specification ("Lane clock gates", "Performance counters") and the register map ("Lane
// clock gating"), through the APB4 agent and the host agent. The lanes' and units' gated
// clocks are counted by tb_lane_clk_probe and tb_unit_clk_probe: a lane (unit) is gated in a
// cycle when its clock does not rise at the edge that ends it. Checked:
// - after reset and the VRF initialization LANE_CG reads EN = 0xFF and OFF = every lane;
// - gating with no quiesce: in idle phases (after reset, after programs) no lane or unit clock
//   rises and LANE_CG.OFF reads every lane; in a scalar-only phase lane 0's clock runs for the
//   scalar requests (the scalar port monitor checks their results against the model) and no
//   other lane's or unit's clock rises;
// - opening under traffic: every lane clock runs in a random program with multiply, divide and
//   FP work, every result checked by the scoreboard; a dispatch offered in cycle d opens every
//   lane for the edge that ends d+1, and no dispatch waits for a gate (o_disp_ready is high
//   when a dispatch is offered to an idle, gated block that is not quiesced);
// - LANE_CG.EN: with a random set of bits cleared, those lanes are clocked in every cycle of
//   an idle phase and the others are gated, OFF reads the others, and a program runs;
// - quiesce with gating: after QUIESCE.ACK with no dispatch offered every lane is gated, OFF
//   reads every lane and scalar requests open lane 0 alone; a program offered meanwhile opens
//   the lanes but is not dispatched; after the release it runs (it stores every vector
//   register and adds some, so the VRF survived the gating: the scoreboard checks every VRF
//   write and the memory image); then a random quiesce on the pin under traffic with scalar
//   requests (at least one gated cycle);
// - CG_LANE_GATED and CG_UNIT_GATED, read after every phase: their increase since a first
//   read at the start of the body equals the bench's own count of gated lane and unit cycles
//   between the two reads' access cycles, each shifted by two cycles (an event of cycle t
//   shows in the registers from t+2); at the end INSN_RETIRED and EG_WRITES equal the
//   scoreboard's counts and RD_LAT_HIST the bench's observation (rd_lat_monitor).
// Scan enable and MBIST, which also open the gates, are held inactive by the harness.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_clkgate extends test_base;
  localparam int unsigned NL = pip_pkg::NLANES;
  localparam int unsigned NU = tb_lane_clk_pkg::NUNITS;
  // Register offsets (register map, "Summary")
  localparam logic [11:0] A_QUIESCE = 12'h030;
  localparam logic [11:0] A_LANE_CG = 12'h034;
  localparam logic [11:0] A_INSN_RETIRED = 12'h100;
  localparam logic [11:0] A_EG_WRITES = 12'h108;
  localparam logic [11:0] A_RD_LAT_HIST = 12'h148;
  localparam logic [11:0] A_CG_LANE_GATED = 12'h188;
  localparam logic [11:0] A_CG_UNIT_GATED = 12'h190;
  localparam int unsigned IDLE_SETTLE = 32;  // cycles after the last activity
  localparam int unsigned IDLE_WINDOW = 200;
  // An event of cycle t shows in a counter from t+2 (control block, "Performance counters")
  localparam longint unsigned CNT_LAT = 2;

  host_rand_seq seq;
  rd_lat_monitor lat_mon;
  logic [7:0] all;
  // Background watch (sampled at the falling edge; cycle c is the one whose falling edge
  // sees cvif.cycle == c)
  longint unsigned prev_edges[NL];
  longint unsigned prev_uedges[NL][NU];
  bit prev_valid;
  bit prev_disp_valid;  // in the cycle before the checked one
  bit chk_disp_valid;  // in the checked cycle
  bit chk_disp_ready;
  bit chk_all_gated;
  longint unsigned gated_cycles[NL];
  longint unsigned cum_lane[$];  // gated lane-cycles of cycles first_cyc .. first_cyc + i
  longint unsigned cum_unit[$];  // gated unit-cycles, likewise
  longint unsigned first_cyc;
  longint unsigned last_access;  // access cycle of the last completed APB transfer
  // First reads of CG_LANE_GATED and CG_UNIT_GATED: value and access cycle
  longint unsigned base_val[2];
  longint unsigned base_acc[2];
  logic [7:0] en_bits;  // LANE_CG.EN as written
  bit quiesced;  // a quiesce is requested by the test (dispatch may be held)
  int unsigned n_apb;
  int unsigned n_cnt_checks;
  int unsigned n_offer_checks;

  function new();
    super.new();
    name = "clkgate";
  endfunction

  virtual function void configure();
    cfg.n_insns = 150;
    cfg.lat_min = 40;
    cfg.lat_max = 80;
    // Multiply, divide and FP work, so that the unit gates open under traffic
    cfg.w_imul  = 8;
    cfg.w_idiv  = 2;
    cfg.w_ffma  = 8;
  endfunction

  virtual function string prepare();
    e.init_data();
    e.init_system();
    lat_mon = new(e.avif, e.cvif);
    seq = new(cfg, e.hdec);
    if (seq.randomize() == 0) return "host_rand_seq: randomize() failed";
    return "";
  endfunction

  // ---- APB4 accesses through the agent
  task automatic rd32(logic [11:0] a, output logic [31:0] d);
    apb_item it = new();
    it.write = 0;
    it.addr  = a;
    it.strb  = 4'hF;
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    n_apb++;
    if (it.slverr) tb_log::error($sformatf("APB read of mapped address %h: PSLVERR", a));
    d = it.rdata;
  endtask

  task automatic wr32(logic [11:0] a, logic [31:0] d);
    apb_item it = new();
    it.write = 1;
    it.addr  = a;
    it.wdata = d;
    it.strb  = 4'hF;
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    n_apb++;
    if (it.slverr) tb_log::error($sformatf("APB write of mapped address %h: PSLVERR", a));
  endtask

  // 64-bit register: the low half captures the value of its access cycle (returned in acc).
  task automatic rd64(logic [11:0] a, output longint unsigned v, output longint unsigned acc);
    logic [31:0] lo;
    logic [31:0] hi;
    rd32(a, lo);
    acc = last_access;
    rd32(a + 12'd4, hi);
    v = {hi, lo};
  endtask

  task automatic set_en(logic [7:0] en);
    wr32(A_LANE_CG, {24'h0, en});
    en_bits = en;
  endtask

  task automatic expect_lane_cg(string what, logic [7:0] off);
    logic [31:0] d;
    rd32(A_LANE_CG, d);
    if (d !== {16'h0, off, en_bits}) begin
      tb_log::error($sformatf("%s: LANE_CG %h, expected OFF %h EN %h", what, d, off, en_bits));
    end
  endtask

  // ---- gated clocks
  function automatic longint unsigned edges(int unsigned l);
    return tb_lane_clk_pkg::g_edges[l];
  endfunction

  function automatic longint unsigned uedges(int unsigned l, int unsigned u);
    return tb_lane_clk_pkg::g_unit_edges[l][u];
  endfunction

  // Every falling edge of cycle c accounts for cycle c - 1 (its closing edge has passed):
  // gated lanes and units, the opening rule for a dispatch offered in c - 2, and a dispatch
  // offer to a gated idle block in c - 1.
  task automatic watch();
    forever begin
      @(negedge e.cvif.clk);
      if (e.pvif.psel && e.pvif.penable && e.pvif.pready) last_access = e.cvif.cycle;
      if (!e.cvif.rst_n) begin
        prev_valid = 0;
      end else begin
        if (prev_valid) account(e.cvif.cycle - 1);
        prev_valid = 1;
      end
      for (int unsigned l = 0; l < NL; l++) begin
        prev_edges[l] = edges(l);
        for (int unsigned u = 0; u < NU; u++) prev_uedges[l][u] = uedges(l, u);
      end
      prev_disp_valid = chk_disp_valid;
      chk_disp_valid  = (e.hvif.disp_valid === 1'b1);
      chk_disp_ready  = (e.hvif.disp_ready === 1'b1);
    end
  endtask

  function automatic void account(longint unsigned c);
    longint unsigned nl = 0;
    longint unsigned nu = 0;
    bit all_gated = 1;
    for (int unsigned l = 0; l < NL; l++) begin
      bit lane_ticked = (edges(l) != prev_edges[l]);
      if (!lane_ticked) begin
        gated_cycles[l]++;
        nl++;
        if (prev_disp_valid) begin
          tb_log::error($sformatf(
                        "cycle %0d: lane %0d gated in the cycle after a dispatch offer", c, l));
        end
      end else begin
        all_gated = 0;
      end
      for (int unsigned u = 0; u < NU; u++) begin
        if (uedges(l, u) == prev_uedges[l][u]) begin
          nu++;
        end else if (!lane_ticked) begin
          tb_log::error($sformatf("cycle %0d: unit %0d of gated lane %0d clocked", c, u, l));
        end
      end
    end
    // A gated, idle block takes an offered dispatch at once (no instruction waits for a gate).
    if (all_gated && chk_disp_valid && !quiesced) begin
      n_offer_checks++;
      if (!chk_disp_ready) begin
        tb_log::error($sformatf(
                      "cycle %0d: dispatch offered to the gated block, o_disp_ready low", c));
      end
    end
    if (cum_lane.size() == 0) first_cyc = c;
    if (c != first_cyc + longint'(cum_lane.size())) begin
      tb_log::error($sformatf("clock watch: cycle %0d accounted out of order", c));
    end
    cum_lane.push_back(((cum_lane.size() == 0) ? 0 : cum_lane[$]) + nl);
    cum_unit.push_back(((cum_unit.size() == 0) ? 0 : cum_unit[$]) + nu);
  endfunction

  // The bench's gated counts of cycles up to and including c.
  function automatic longint unsigned bench_count(bit unit, longint unsigned c);
    if (cum_lane.size() == 0 || c < first_cyc) return 0;
    if (c - first_cyc >= longint'(cum_lane.size())) begin
      tb_log::error($sformatf("clock watch: cycle %0d not accounted yet", c));
      return 0;
    end
    return unit ? cum_unit[c-first_cyc] : cum_lane[c-first_cyc];
  endfunction

  task automatic cg_baseline();
    rd64(A_CG_LANE_GATED, base_val[0], base_acc[0]);
    rd64(A_CG_UNIT_GATED, base_val[1], base_acc[1]);
  endtask

  // Counter increase since the baseline against the bench's count over the same cycles.
  task automatic check_cg_counters(string what);
    string nm[2] = '{"CG_LANE_GATED", "CG_UNIT_GATED"};
    logic [11:0] a[2] = '{A_CG_LANE_GATED, A_CG_UNIT_GATED};
    n_cnt_checks++;
    for (int unsigned k = 0; k < 2; k++) begin
      longint unsigned v;
      longint unsigned acc;
      longint unsigned got;
      longint unsigned exp;
      rd64(a[k], v, acc);
      got = v - base_val[k];
      exp = bench_count(k[0], acc - CNT_LAT) - bench_count(k[0], base_acc[k] - CNT_LAT);
      if (got != exp) begin
        tb_log::error($sformatf(
                      "%s: %s rose by %0d (access cycles %0d..%0d), bench's gated cycles %0d",
                      what,
                      nm[k],
                      got,
                      base_acc[k],
                      acc,
                      exp
                      ));
      end else begin
        tb_log::debug($sformatf("%s: %s rose by %0d as counted", what, nm[k], got));
      end
    end
  endtask

  // Edges of every lane and unit over n cycles, between two falling edges.
  task automatic count_edges(int unsigned n, output longint unsigned cnt[NL],
                             output longint unsigned ucnt[NL][NU]);
    longint unsigned e0[NL];
    longint unsigned u0[NL] [NU];
    @(negedge e.cvif.clk);
    for (int unsigned l = 0; l < NL; l++) begin
      e0[l] = edges(l);
      for (int unsigned u = 0; u < NU; u++) u0[l][u] = uedges(l, u);
    end
    repeat (n) @(negedge e.cvif.clk);
    for (int unsigned l = 0; l < NL; l++) begin
      cnt[l] = edges(l) - e0[l];
      for (int unsigned u = 0; u < NU; u++) ucnt[l][u] = uedges(l, u) - u0[l][u];
    end
  endtask

  // Lanes in on_mask: an edge in every cycle of the window; the others: none. Units: none.
  task automatic expect_clocks(string what, logic [7:0] on_mask, int unsigned n);
    longint unsigned cnt [NL];
    longint unsigned ucnt[NL] [NU];
    count_edges(n, cnt, ucnt);
    for (int unsigned l = 0; l < NL; l++) begin
      longint unsigned exp = on_mask[l] ? longint'(n) : 0;
      if (cnt[l] != exp) begin
        tb_log::error(
            $sformatf(
            "%s: lane %0d clock rose %0d times in %0d cycles, expected %0d", what, l, cnt[l], n, exp
            ));
      end
      for (int unsigned u = 0; u < NU; u++) begin
        if (ucnt[l][u] != 0) begin
          tb_log::error(
              $sformatf(
              "%s: unit %0d of lane %0d clock rose %0d times (idle)", what, u, l, ucnt[l][u]));
        end
      end
    end
  endtask

  // Idle (no quiesce): after IDLE_SETTLE quiet cycles the lanes whose EN bit is set are gated
  // for a whole window and read as OFF, the others clocked in every cycle.
  task automatic idle_phase(string what);
    logic [7:0] lanes = all & en_bits;
    e.wait_idle();
    e.wait_cycles(IDLE_SETTLE);
    expect_clocks({what, ": idle"}, all & ~lanes, IDLE_WINDOW);
    expect_lane_cg({what, ": idle"}, lanes);
    check_cg_counters({what, ": idle"});
  endtask

  // ---- programs
  task automatic run_random(string what, int unsigned n, int unsigned w_sreq);
    host_rand_seq s;
    longint unsigned e0[NL];
    e.cfg.n_insns = n;
    e.cfg.w_sreq = w_sreq;
    s = new(e.cfg, e.hdec);
    if (s.randomize() == 0) begin
      tb_log::error($sformatf("host_rand_seq: randomize() failed (%s)", what));
      return;
    end
    for (int unsigned l = 0; l < NL; l++) e0[l] = edges(l);
    e.host.load(s);
    e.wait_idle();
    for (int unsigned l = 0; l < NL; l++) begin
      if (edges(l) == e0[l]) tb_log::error($sformatf("%s: lane %0d clock never ran", what, l));
    end
  endtask

  function logic [31:0] vadd_vv(int vd, int vs2, int vs1);
    return host_isa::opv(6'b000000, pip_isa_pkg::F3_OPIVV, 1, vs2, vs1, vd);
  endfunction

  // Stores every vector register (vse32, LMUL 1, VLMAX) to its own block, with a few adds in
  // between that read and write registers kept through the gating.
  function host_seq store_all(int unsigned round);
    host_seq s = new();
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1);
    int unsigned slot = round % 8;
    longint unsigned base = cfg.data_base + 64'h8000 + 64'h800 * longint'(slot);
    for (int r = 0; r < 32; r++) begin
      if (r % 8 == 7) begin
        void'(s.add_vec(
            "vadd.vv",
            vadd_vv(
                r, (r + 3) % 32, (r + 11) % 32
            ),
            0,
            pip_isa_pkg::SEW_32,
            pip_isa_pkg::LMUL_1,
            vl
        ));
      end
      void'(s.add_vec(
          "vse32",
          host_isa::mem(
              1, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(4), r
          ),
          base + 64 * longint'(r),
          pip_isa_pkg::SEW_32,
          pip_isa_pkg::LMUL_1,
          vl
      ));
    end
    return s;
  endfunction

  // n scalar requests; returns when all are answered. Lane 0's clock must run for them and no
  // clock of lanes in quiet (lanes other than 0 that are gated meanwhile) may rise.
  task automatic scalar_requests(string what, int unsigned n, logic [7:0] quiet);
    longint unsigned e0[NL];
    longint unsigned u0[NL][NU];
    int unsigned k;
    for (int unsigned l = 0; l < NL; l++) begin
      e0[l] = edges(l);
      for (int unsigned u = 0; u < NU; u++) u0[l][u] = uedges(l, u);
    end
    for (int unsigned i = 0; i < n; i++) e.sreq_drv.push_random();
    for (k = 0; k < 3000; k++) begin
      e.wait_cycles(1);
      if (e.sreq_drv.idle() && e.sreq_mon.outstanding() == 0) break;
    end
    if (k == 3000) tb_log::error({what, ": scalar requests not answered in 3000 cycles"});
    if (edges(0) == e0[0]) tb_log::error({what, ": lane 0 clock did not run"});
    for (int unsigned l = 1; l < NL; l++) begin
      if (!quiet[l]) continue;
      if (edges(l) != e0[l]) begin
        tb_log::error(
            $sformatf(
            "%s: lane %0d clock rose %0d times for scalar requests", what, l, edges(l) - e0[l]));
      end
      for (int unsigned u = 0; u < NU; u++) begin
        if (uedges(l, u) != u0[l][u]) begin
          tb_log::error($sformatf(
                        "%s: unit %0d of lane %0d clock rose for scalar requests", what, u, l));
        end
      end
    end
  endtask

  task automatic quiesce_on();
    logic [31:0] d;
    int unsigned k;
    quiesced = 1;
    wr32(A_QUIESCE, 32'h1);
    for (k = 0; k < 400; k++) begin
      rd32(A_QUIESCE, d);
      if (d[1]) break;
    end
    if (k == 400) tb_log::error("QUIESCE.ACK not set after 400 reads");
  endtask

  // Quiesce with gating: every lane gated while quiesced with nothing offered, scalar requests
  // open lane 0 alone, an offered program opens the lanes and waits, then runs.
  task automatic quiesce_round(int unsigned round);
    host_seq s = store_all(round);
    int unsigned n0;
    longint unsigned cnt[NL];
    longint unsigned ucnt[NL][NU];
    string what = $sformatf("quiesce round %0d", round);
    quiesce_on();
    e.wait_cycles(IDLE_SETTLE);
    expect_clocks({what, ", quiesced"}, 8'h0, IDLE_WINDOW);
    expect_lane_cg({what, ", quiesced"}, all);
    scalar_requests({what, ", quiesced"}, 6, all);
    e.wait_cycles(IDLE_SETTLE);
    expect_clocks({what, ", after the scalar requests"}, 8'h0, 50);
    check_cg_counters({what, ", quiesced"});
    n0 = e.host.n_disp;
    e.host.load(s);
    // Offers open the lanes (the watch checks the cycle after each offer); none is accepted.
    count_edges(100, cnt, ucnt);
    for (int unsigned l = 0; l < NL; l++) begin
      if (cnt[l] == 0)
        tb_log::error($sformatf("%s: lane %0d gated under dispatch offers", what, l));
    end
    if (e.host.n_disp != n0) begin
      tb_log::error($sformatf(
                    "%s: %0d instructions dispatched while quiesced", what, e.host.n_disp - n0));
    end
    wr32(A_QUIESCE, 32'h0);
    e.wait_idle();
    quiesced = 0;
    if (e.host.n_disp != n0 + s.items.size()) begin
      tb_log::error($sformatf(
                    "%s: %0d of %0d instructions dispatched after the quiesce",
                    what,
                    e.host.n_disp - n0,
                    s.items.size()
                    ));
    end
    idle_phase({what, ", after the release"});
  endtask

  // Quiesce on the pin at random during a random program with scalar requests.
  task automatic random_quiesce();
    longint unsigned g0 = 0;
    longint unsigned g1 = 0;
    foreach (gated_cycles[l]) g0 += gated_cycles[l];
    quiesced = 1;
    e.cfg.quiesce_pm = 10;
    run_random("random quiesce", 250, 10);
    e.cfg.quiesce_pm = 0;
    e.wait_idle();
    quiesced = 0;
    foreach (gated_cycles[l]) g1 += gated_cycles[l];
    tb_log::info(
        $sformatf(
        "random quiesce: %0d pin quiesces, %0d gated lane cycles", e.host.n_quiesce, g1 - g0));
    if (e.host.n_quiesce == 0) tb_log::error("random quiesce: no quiesce was requested");
    if (g1 == g0) tb_log::error("random quiesce: no lane clock was ever gated");
  endtask

  task automatic check_counters();
    longint unsigned v;
    longint unsigned acc;
    rd64(A_INSN_RETIRED, v, acc);
    if (v != longint'(e.sb.n_cpl)) begin
      tb_log::error($sformatf("INSN_RETIRED %0d, scoreboard completions %0d", v, e.sb.n_cpl));
    end
    rd64(A_EG_WRITES, v, acc);
    if (v != longint'(e.sb.n_wr)) begin
      tb_log::error($sformatf("EG_WRITES %0d, scoreboard VRF EG writes %0d", v, e.sb.n_wr));
    end
    for (int unsigned b = 0; b < rd_lat_monitor::NBUCKETS; b++) begin
      rd64(A_RD_LAT_HIST + 12'(8 * b), v, acc);
      if (v != lat_mon.counts[b]) begin
        tb_log::error($sformatf(
                      "RD_LAT_HIST[%0d] %0d, bench AXI observation %0d", b, v, lat_mon.counts[b]));
      end
    end
    tb_log::info($sformatf(
                 "counters: %0d instructions, %0d EG writes, %0d read bursts",
                 e.sb.n_cpl,
                 e.sb.n_wr,
                 lat_mon.n_samples
                 ));
  endtask

  virtual task body();
    logic [7:0] keep;
    all = 8'((1 << NL) - 1);
    en_bits = 8'hFF;
    fork
      lat_mon.run();
      watch();
    join_none
    e.wait_cycles(20);
    if (tb_lane_clk_pkg::g_probes != NL || tb_lane_clk_pkg::g_unit_probes != NL) begin
      tb_log::finish($sformatf(
                     "%0d lane and %0d unit clock probes bound for %0d lanes: %s",
                     tb_lane_clk_pkg::g_probes,
                     tb_lane_clk_pkg::g_unit_probes,
                     NL,
                     "the check cannot run"
                     ));
    end
    cg_baseline();
    idle_phase("after reset");
    // Opening under traffic: the random program fills the VRF.
    e.host.load(seq);
    e.wait_idle();
    idle_phase("after the first program");
    scalar_requests("scalar-only phase", 12, all & ~8'h1);
    idle_phase("after the scalar-only phase");
    run_random("traffic phase", 120, 0);
    idle_phase("after the traffic phase");
    // EN bits cleared for a random non-empty set of lanes: those stay clocked.
    keep = 8'(1 + ($urandom % ((1 << NL) - 1)));
    set_en(8'hFF & ~keep);
    idle_phase($sformatf("EN %h", en_bits));
    run_random($sformatf("EN %h, program", en_bits), 60, 0);
    idle_phase($sformatf("EN %h, after a program", en_bits));
    set_en(8'hFF);
    idle_phase("EN restored");
    quiesce_round(0);
    quiesce_round(1);
    random_quiesce();
    idle_phase("after the random quiesce");
    check_counters();
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    if (n_cnt_checks == 0) return "the gated-cycle counters were never checked";
    if (n_offer_checks == 0) return "no dispatch was offered to a gated block";
    for (int unsigned l = 0; l < NL; l++) begin
      tb_log::info($sformatf("lane %0d: %0d gated cycles", l, gated_cycles[l]));
    end
    tb_log::info($sformatf(
                 "clkgate: %0d APB accesses, %0d counter checks, %0d offers to a %s",
                 n_apb,
                 n_cnt_checks,
                 n_offer_checks,
                 "gated block"
                 ));
    return "";
  endfunction
endclass : test_clkgate
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
