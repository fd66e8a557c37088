// test_clkgate: the per-lane clock gates, written from the control block's specification
// ("Lane clock gates") and the register map, through the APB4 agent and the host agent. The
// lanes' gated clocks are counted by tb_lane_clk_probe. Checked:
// - after reset LANE_CG reads 0;
// - gating without a quiesce (architecture, "Control block, DFT, clocking, reset"), with
//   LANE_CG.EN clear: when idle (after reset, after a program) no lane clock rises in 200
//   cycles; with scalar requests only, lane 0's clock runs and no other lane's does; under a
//   random program every lane's clock runs, and the results are checked as everywhere;
// - during a gating round's quiesce: no dispatch handshake is possible (o_disp_ready low) in a
//   cycle whose closing edge a lane's gate blocks (outside a quiesce the wake-up is hidden
//   behind decode and dispatch continues);
// - LANE_CG.EN alone gates nothing: with every bit set, a program runs with every lane clock
//   running in every cycle and LANE_CG.OFF reads 0;
// - gating while quiesced, for every lane at once and for random subsets: after QUIESCE.ACK,
//   LANE_CG.OFF reads EN and exactly those lanes' clocks stop (no edge in 200 cycles) while the
//   others run; a program offered meanwhile is not dispatched; with lane 0 gated, scalar
//   requests open lane 0 alone, get their responses (the scalar port monitor checks them
//   against the model) and lane 0 closes again; after the request is cleared LANE_CG.OFF reads
//   0, every clock runs, and the held program, which stores every vector register and adds
//   some, matches the reference model: the VRF contents survived the gating (the scoreboard
//   checks every VRF write and the memory image);
// - quiesce raised at random on the pin during a random program with scalar requests, every EN
//   bit set: the gates close and open under traffic (at least one gated cycle is required)
//   and every result matches the model;
// - at the end INSN_RETIRED and EG_WRITES equal the scoreboard's counts and RD_LAT_HIST the
//   bench's own observation of the AXI read handshakes (rd_lat_monitor).
// Scan enable and MBIST, which also open the gates, are held inactive by the harness.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_clkgate extends test_base;
  localparam int unsigned NL = pip_pkg::NLANES;
  // Register offsets (register map, "Summary")
  localparam logic [11:0] A_QUIESCE = 12'h030;
  localparam logic [11:0] A_LANE_CG = 12'h034;
  localparam logic [11:0] A_INSN_RETIRED = 12'h100;
  localparam logic [11:0] A_EG_WRITES = 12'h108;
  localparam logic [11:0] A_RD_LAT_HIST = 12'h148;
  localparam int unsigned GATE_WINDOW = 200;

  host_rand_seq    seq;
  rd_lat_monitor   lat_mon;
  // Background watch of the lane clocks (sampled at the falling edge)
  longint unsigned prev_edges                                                           [NL];
  bit              prev_ready;
  bit              prev_valid;
  longint unsigned gated_cycles                                                         [NL];
  int unsigned     n_apb;
  int unsigned     n_rounds;
  bit              q_gating;  // inside a gating round's quiesce (dispatch must be held)
  localparam int unsigned IDLE_SETTLE = 32;  // cycles after the last activity
  localparam int unsigned IDLE_WINDOW = 200;

  function new();
    super.new();
    name = "clkgate";
  endfunction

  virtual function void configure();
    cfg.n_insns = 150;
    cfg.lat_min = 40;
    cfg.lat_max = 80;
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

  task automatic rd64(logic [11:0] a, output longint unsigned v);
    logic [31:0] lo;
    logic [31:0] hi;
    rd32(a, lo);
    rd32(a + 12'd4, hi);
    v = {hi, lo};
  endtask

  task automatic expect_lane_cg(string what, logic [7:0] en, logic [7:0] off);
    logic [31:0] d;
    rd32(A_LANE_CG, d);
    if (d !== {16'h0, off, en}) begin
      tb_log::error($sformatf("%s: LANE_CG %h, expected OFF %h EN %h", what, d, off, en));
    end
  endtask

  // ---- lane clocks
  function automatic longint unsigned edges(int unsigned l);
    return tb_lane_clk_pkg::g_edges[l];
  endfunction

  // Every falling edge: a lane whose clock did not rise at the edge that ended the previous
  // cycle was gated in that cycle, which must not have been a cycle with o_disp_ready high.
  task automatic watch();
    forever begin
      @(negedge e.cvif.clk);
      if (!e.cvif.rst_n) begin
        prev_valid = 0;
      end else begin
        for (int unsigned l = 0; l < NL; l++) begin
          bit ticked = (edges(l) != prev_edges[l]);
          if (prev_valid && !ticked) begin
            gated_cycles[l]++;
            if (prev_ready && q_gating) begin
              tb_log::error($sformatf(
                            "cycle %0d: o_disp_ready high while lane %0d's clock is gated",
                            e.cvif.cycle - 1,
                            l
                            ));
            end
          end
        end
        prev_valid = 1;
      end
      for (int unsigned l = 0; l < NL; l++) prev_edges[l] = edges(l);
      prev_ready = (e.hvif.disp_ready === 1'b1);
    end
  endtask

  // Edges of every lane over n cycles, between two falling edges.
  task automatic count_edges(int unsigned n, output longint unsigned cnt[NL]);
    longint unsigned e0[NL];
    @(negedge e.cvif.clk);
    for (int unsigned l = 0; l < NL; l++) e0[l] = edges(l);
    repeat (n) @(negedge e.cvif.clk);
    for (int unsigned l = 0; l < NL; l++) cnt[l] = edges(l) - e0[l];
  endtask

  // Lanes in mask: no edge in the window; the others: an edge in every cycle.
  task automatic expect_clocks(string what, logic [7:0] off_mask, int unsigned n);
    longint unsigned cnt[NL];
    count_edges(n, cnt);
    for (int unsigned l = 0; l < NL; l++) begin
      longint unsigned exp = off_mask[l] ? 0 : longint'(n);
      if (cnt[l] != exp) begin
        tb_log::error(
            $sformatf(
            "%s: lane %0d clock rose %0d times in %0d cycles, expected %0d", what, l, cnt[l], n, exp
            ));
      end
    end
  endtask

  // ---- programs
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

  task automatic quiesce_on();
    logic [31:0] d;
    int unsigned k;
    wr32(A_QUIESCE, 32'h1);
    for (k = 0; k < 400; k++) begin
      rd32(A_QUIESCE, d);
      if (d[1]) break;
    end
    if (k == 400) tb_log::error("QUIESCE.ACK not set after 400 reads");
  endtask

  // One round: gate the lanes of mask while quiesced, with a program offered meanwhile.
  task automatic gate_round(int unsigned round, logic [7:0] mask);
    host_seq s = store_all(round);
    int unsigned n0;
    logic [NL-1:0] lanes = mask[NL-1:0];
    string what = $sformatf("round %0d (EN %h)", round, mask);
    n_rounds++;
    wr32(A_LANE_CG, {24'h0, mask});
    expect_lane_cg({what, ", before the quiesce"}, mask, 8'h0);
    quiesce_on();
    q_gating = 1;
    e.wait_cycles(4);
    expect_lane_cg({what, ", quiesced"}, mask, 8'(lanes));
    n0 = e.host.n_disp;
    e.host.load(s);
    expect_clocks({what, ", quiesced"}, 8'(lanes), GATE_WINDOW);
    if (e.hvif.disp_ready !== 1'b0) tb_log::error({what, ": o_disp_ready high while quiesced"});
    if (lanes[0]) begin
      // Scalar requests open lane 0 alone while they are in flight.
      longint unsigned e0[NL];
      int unsigned k;
      for (int unsigned l = 0; l < NL; l++) e0[l] = edges(l);
      for (int unsigned i = 0; i < 4; i++) e.sreq_drv.push_random();
      for (k = 0; k < 2000; k++) begin
        e.wait_cycles(1);
        if (e.sreq_drv.idle() && e.sreq_mon.outstanding() == 0) break;
      end
      if (k == 2000) tb_log::error({what, ": scalar requests not answered in 2000 cycles"});
      if (edges(0) == e0[0])
        tb_log::error({what, ": lane 0 clock did not run for the scalar requests"});
      for (int unsigned l = 1; l < NL; l++) begin
        if (lanes[l] && edges(l) != e0[l]) begin
          tb_log::error(
              $sformatf(
              "%s: lane %0d clock ran for a scalar request (%0d edges)", what, l, edges(l) - e0[l]
              ));
        end
      end
      e.wait_cycles(8);
      expect_lane_cg({what, ", after the scalar requests"}, mask, 8'(lanes));
      expect_clocks({what, ", after the scalar requests"}, 8'(lanes), 50);
    end
    if (e.host.n_disp != n0) begin
      tb_log::error(
          $sformatf(
          "%s: %0d instructions dispatched while lanes were gated", what, e.host.n_disp - n0));
    end
    wr32(A_QUIESCE, 32'h0);
    q_gating = 0;
    expect_lane_cg({what, ", after the quiesce"}, mask, 8'h0);
    e.wait_idle();
    if (e.host.n_disp != n0 + s.items.size()) begin
      tb_log::error($sformatf(
                    "%s: %0d of %0d instructions dispatched after the quiesce",
                    what,
                    e.host.n_disp - n0,
                    s.items.size()
                    ));
    end
    expect_clocks({what, ", resumed"}, 8'h0, 20);
  endtask

  // Quiesce on the pin at random during a random program with scalar requests.
  task automatic random_quiesce();
    host_rand_seq s2;
    longint unsigned g0 = 0;
    longint unsigned g1 = 0;
    foreach (gated_cycles[l]) g0 += gated_cycles[l];
    e.cfg.n_insns = 250;
    e.cfg.w_sreq = 10;
    s2 = new(e.cfg, e.hdec);
    if (s2.randomize() == 0) begin
      tb_log::error("host_rand_seq: randomize() failed (random quiesce phase)");
      return;
    end
    wr32(A_LANE_CG, 32'hFF);
    e.cfg.quiesce_pm = 10;
    e.host.load(s2);
    e.wait_idle();
    e.cfg.quiesce_pm = 0;
    e.wait_idle();
    foreach (gated_cycles[l]) g1 += gated_cycles[l];
    tb_log::info(
        $sformatf(
        "random quiesce: %0d pin quiesces, %0d gated lane cycles", e.host.n_quiesce, g1 - g0));
    if (g1 == g0) tb_log::error("random quiesce: no lane clock was ever gated");
    wr32(A_LANE_CG, 32'h0);
  endtask

  // ---- gating without a quiesce (architecture, "Control block, DFT, clocking, reset": a
  // lane's gate closes on its own whenever the lane has nothing in flight and the IB holds
  // nothing for it, lane 0 stays clocked while the scalar port is busy)
  // Idle: after IDLE_SETTLE quiet cycles no lane clock rises in IDLE_WINDOW cycles.
  task automatic idle_phase(string what);
    e.wait_idle();
    e.wait_cycles(IDLE_SETTLE);
    expect_clocks({what, ": idle, not quiesced"}, 8'((1 << NL) - 1), IDLE_WINDOW);
  endtask

  // Scalar requests only: lane 0's clock runs for them, no other lane's clock rises.
  task automatic scalar_phase();
    longint unsigned e0[NL];
    int unsigned k;
    e.wait_idle();
    e.wait_cycles(IDLE_SETTLE);
    for (int unsigned l = 0; l < NL; l++) e0[l] = edges(l);
    for (int unsigned i = 0; i < 12; i++) e.sreq_drv.push_random();
    for (k = 0; k < 3000; k++) begin
      e.wait_cycles(1);
      if (e.sreq_drv.idle() && e.sreq_mon.outstanding() == 0) break;
    end
    if (k == 3000) tb_log::error("scalar-only phase: requests not answered in 3000 cycles");
    if (edges(0) == e0[0]) tb_log::error("scalar-only phase: lane 0 clock did not run");
    for (int unsigned l = 1; l < NL; l++) begin
      if (edges(l) != e0[l]) begin
        tb_log::error(
            $sformatf(
            "scalar-only phase: lane %0d clock rose %0d times (no vector work)", l, edges(l) - e0[l]
            ));
      end
    end
    idle_phase("after the scalar-only phase");
  endtask

  // Traffic after an idle phase: every lane clock runs again, every result checked.
  task automatic traffic_phase();
    host_rand_seq s3;
    longint unsigned e0[NL];
    e.cfg.n_insns = 120;
    e.cfg.w_sreq = 0;
    s3 = new(e.cfg, e.hdec);
    if (s3.randomize() == 0) begin
      tb_log::error("host_rand_seq: randomize() failed (traffic phase)");
      return;
    end
    for (int unsigned l = 0; l < NL; l++) e0[l] = edges(l);
    e.host.load(s3);
    e.wait_idle();
    for (int unsigned l = 0; l < NL; l++) begin
      if (edges(l) == e0[l]) begin
        tb_log::error($sformatf("traffic phase: lane %0d clock never ran", l));
      end
    end
    idle_phase("after the traffic phase");
  endtask

  task automatic check_counters();
    longint unsigned v;
    rd64(A_INSN_RETIRED, v);
    if (v != longint'(e.sb.n_cpl)) begin
      tb_log::error($sformatf("INSN_RETIRED %0d, scoreboard completions %0d", v, e.sb.n_cpl));
    end
    rd64(A_EG_WRITES, v);
    if (v != longint'(e.sb.n_wr)) begin
      tb_log::error($sformatf("EG_WRITES %0d, scoreboard VRF EG writes %0d", v, e.sb.n_wr));
    end
    for (int unsigned b = 0; b < rd_lat_monitor::NBUCKETS; b++) begin
      rd64(A_RD_LAT_HIST + 12'(8 * b), v);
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
    logic [7:0] all = 8'((1 << NL) - 1);
    fork
      lat_mon.run();
      watch();
    join_none
    e.wait_cycles(20);
    if (tb_lane_clk_pkg::g_probes != NL) begin
      tb_log::finish($sformatf(
                     "%0d lane clock probes bound for %0d lanes: the check cannot run",
                     tb_lane_clk_pkg::g_probes,
                     NL
                     ));
    end
    expect_lane_cg("after reset", 8'h0, 8'h0);
    idle_phase("after reset");
    // The random program fills the VRF.
    e.host.load(seq);
    e.wait_idle();
    idle_phase("after the first program");
    scalar_phase();
    traffic_phase();
    // EN alone gates nothing.
    wr32(A_LANE_CG, 32'(all));
    e.host.load(store_all(8));
    expect_clocks("EN set, not quiesced", 8'h0, 100);
    e.wait_idle();
    expect_lane_cg("EN set, not quiesced", all, 8'h0);
    wr32(A_LANE_CG, 32'h0);
    // Gating while quiesced: every lane, then random subsets with and without lane 0.
    gate_round(0, all);
    gate_round(1, 8'(1 + ($urandom % ((1 << NL) - 1))) | 8'h1);
    gate_round(2, (NL > 1) ? (8'($urandom % ((1 << NL) - 1)) & ~8'h1) | 8'h2 : all);
    gate_round(3, 8'(1 + ($urandom % ((1 << NL) - 1))) | (8'($urandom) & ~all));
    wr32(A_LANE_CG, 32'h0);
    random_quiesce();
    check_counters();
  endtask

  virtual function string check();
    if (e.host.n_cpl == 0) return "no instruction completed";
    if (n_rounds != 4) return $sformatf("%0d of 4 gating rounds ran", n_rounds);
    for (int unsigned l = 0; l < NL; l++) begin
      tb_log::info($sformatf("lane %0d: %0d gated cycles", l, gated_cycles[l]));
    end
    tb_log::info($sformatf("clkgate: %0d APB accesses", n_apb));
    return "";
  endfunction
endclass : test_clkgate
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
