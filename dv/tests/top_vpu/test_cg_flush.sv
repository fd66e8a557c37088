// test_cg_flush: lane clock gates around a killed indexed load (control block specification,
// "Lane clock gates": a gated lane gets no VRF access, pip_lane's assertion
// a_gated_no_vrf_access; LSU specification: a kill during index reads drains the walk's
// requests; host interface specification, "Commit" and "Flush"). Each point starts from the
// idle VPU with every lane gated (no lane clock edge in 4 cycles, within 200 cycles of the
// last activity; a point that does not get there fails). Then vluxei32.v v8, (a0), v16 (SEW
// 32, LMUL 1 or 4, vl = VLMAX, indices inside one page) is dispatched and never committed:
// - +cg_kind=mispredict (default): the host flushes it 4 to 16 cycles after its dispatch;
// - +cg_kind=trap: its index group v24 sends element k (random) to a page whose translation
//   faults for loads, so it resolves as a memory trap; the host does not take the trap but
//   flushes the instruction 1 to 6 cycles after the resolution (host interface, "Commit").
// The next instruction is dispatched exactly 2 or 3 cycles after the flush: vadd.vv v12, v16,
// v20 (ARITH0 reads the index group) or vluxei32.v v12, (a0), v16 (the index reader again).
// Every point of LMUL x distance x gap x next instruction runs. Checked: the pip_lane assertions
// (the bench runs with assertions on), every VRF write, completion and the final memory of
// the following instructions against the reference model (scoreboard), and the stimulus
// itself: the flush at its distance, the next dispatch at its gap, a trap resolution before
// the flush for cg_kind=trap.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_cg_flush extends test_base;
  localparam int unsigned NL = pip_pkg::NLANES;
  localparam int unsigned VB = pip_cfg_pkg::VLEN / 8;
  localparam int R_IDX = 16;  // index group (within the a0 page)
  localparam int R_ADD = 20;  // vadd operand
  localparam int R_TIDX = 24;  // index group with one element in the faulting page
  localparam int R_KILL = 8;  // destination of the killed load
  localparam int R_NEXT = 12;  // destination of the next instruction
  localparam int unsigned GATED_RUN = 4;  // cycles without a lane edge: gated
  localparam int unsigned GATE_WAIT = 200;

  string kind;
  bit trap;
  longint unsigned a_idx;  // index values (LMUL 4 group)
  longint unsigned a_tidx;  // index values with the faulting element
  longint unsigned a_add;
  longint unsigned a0;  // base of the indexed loads (its page translates)
  longint unsigned a_fault;  // the page whose load translation faults
  int unsigned k_fault;  // the faulting element
  int unsigned n_points;
  int unsigned n_ok;

  function new();
    super.new();
    name = "cg_flush";
  endfunction

  virtual function void configure();
    cfg.lat_min = 10;
    cfg.lat_max = 30;
    cfg.disp_gap_pct = 0;
    cfg.cdly_min = 0;
    cfg.cdly_max = 2;
  endfunction

  local function void put32(longint unsigned a, logic [31:0] v);
    for (int j = 0; j < 4; j++) e.hooks.init8(a + longint'(j), v[8*j+:8]);
  endfunction

  local function logic [31:0] vle32(int vd);
    return host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, vd);
  endfunction

  local function logic [31:0] vluxei32(int vd, int vs2);
    return host_isa::mem_mop(0, pip_isa_pkg::MOP_IDX_UNORD, 1, vs2, 10, pip_isa_pkg::MW_E32, vd);
  endfunction

  virtual function string prepare();
    int unsigned n4 = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4);
    int unsigned n1 = host_isa::vlmax(pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_1);
    host_seq s = new();
    if (!$value$plusargs("cg_kind=%s", kind)) kind = "mispredict";
    if (kind != "mispredict" && kind != "trap") return {"unknown +cg_kind=", kind};
    trap = (kind == "trap");
    e.init_data();
    a_idx = cfg.data_base;
    a_tidx = cfg.data_base + longint'(4 * VB);
    a_add = cfg.data_base + longint'(8 * VB);
    a0 = cfg.data_base + 64'h1000;
    a_fault = cfg.data_base + 64'h2000;
    for (int unsigned i = 0; i < n4; i++) begin
      logic [31:0] off = 32'(4 * $urandom_range(1023));
      put32(a_idx + longint'(4 * i), off);
      put32(a_tidx + longint'(4 * i), off);
    end
    // The faulting element k of the trap index group: in its first register, after element 0,
    // so that both LMUL 1 and LMUL 4 trap at k > 0.
    k_fault = $urandom_range(n1 - 1, 1);
    put32(a_tidx + longint'(4 * k_fault), 32'h1000 + 32'(4 * $urandom_range(1023)));
    e.tbl.fault_ld[a_fault>>12] = xlate_table::FAULT_PAGE;
    e.hooks.set_model_fault(a_fault >> 12);
    void'(s.add_vec(
        "vle32 (indices)", vle32(R_IDX), a_idx, pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4, n4
    ));
    void'(s.add_vec(
        "vle32 (indices, one faulting)",
        vle32(
            R_TIDX
        ),
        a_tidx,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_4,
        n4
    ));
    void'(s.add_vec(
        "vle32 (vadd operand)", vle32(R_ADD), a_add, pip_isa_pkg::SEW_32, pip_isa_pkg::LMUL_4, n4
    ));
    e.host.load(s);
    return "";
  endfunction

  // Waits until the host is idle and then for GATED_RUN cycles in which no lane clock rises;
  // returns 0 when that does not happen within GATE_WAIT cycles.
  task automatic wait_gated(output bit ok);
    longint unsigned prev[NL];
    int unsigned run = 0;
    e.wait_idle();
    @(negedge e.cvif.clk);
    for (int unsigned l = 0; l < NL; l++) prev[l] = tb_lane_clk_pkg::g_edges[l];
    ok = 0;
    for (int unsigned c = 0; c < GATE_WAIT && !ok; c++) begin
      bit any = 0;
      @(negedge e.cvif.clk);
      for (int unsigned l = 0; l < NL; l++) begin
        if (tb_lane_clk_pkg::g_edges[l] != prev[l]) any = 1;
        prev[l] = tb_lane_clk_pkg::g_edges[l];
      end
      run = any ? 0 : run + 1;
      ok  = (run >= GATED_RUN);
    end
  endtask

  task automatic point(int unsigned lmul_l2, int unsigned delay, int unsigned gap, bit next_idx);
    host_seq s = new();
    host_item kill;
    bit ok;
    logic [2:0] lm = host_isa::lmul_enc(int'(lmul_l2));
    int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, lm);
    string from = trap ? "resolution" : "dispatch";
    string nxt = next_idx ? "vluxei32.v" : "vadd.vv";
    string what = $sformatf(
        "%s LMUL %0d, flush %0d cycles after the %s, next (%s) %0d cycles later",
        kind,
        1 << lmul_l2,
        delay,
        from,
        nxt,
        gap
    );
    n_points++;
    tb_log::info($sformatf("point %0d: %s", n_points, what));
    wait_gated(ok);
    if (!ok) begin
      tb_log::error($sformatf("%s: lanes not gated within %0d idle cycles", what, GATE_WAIT));
      return;
    end
    kill = s.add_vec(
        "vluxei32.v (killed)",
        vluxei32(
            R_KILL, trap ? R_TIDX : R_IDX
        ),
        a0,
        pip_isa_pkg::SEW_32,
        lm,
        vl
    );
    if (next_idx) begin
      void'(s.add_vec("vluxei32.v", vluxei32(R_NEXT, R_IDX), a0, pip_isa_pkg::SEW_32, lm, vl));
    end else begin
      void'(s.add_vec(
          "vadd.vv",
          host_isa::opv(
              6'b000000, pip_isa_pkg::F3_OPIVV, 1, R_IDX, R_ADD, R_NEXT
          ),
          0,
          pip_isa_pkg::SEW_32,
          lm,
          vl
      ));
    end
    e.host.directed_flush(kill, delay, gap, trap);
    e.host.load(s);
    e.wait_idle();
    if (!e.host.df_flushed) begin
      tb_log::error({what, ": the flush was never driven"});
      return;
    end
    if (trap && !(e.host.df_resolved && e.host.df_res.kind == pip_pkg::RESOL_TRAP)) begin
      tb_log::error({what, ": no trap resolution before the flush (stimulus)"});
      return;
    end
    if (!e.host.df_next_seen || e.host.df_next_gap != longint'(gap)) begin
      tb_log::error($sformatf(
                    "%s: next instruction dispatched %0d cycles after the flush (stimulus)",
                    what,
                    e.host.df_next_gap
                    ));
      return;
    end
    tb_log::debug($sformatf(
                  "%s: dispatched in %0d, flushed in %0d%s",
                  what,
                  e.host.df_disp_cyc,
                  e.host.df_flush_cyc,
                  e.host.df_resolved ? ", after its resolution" : ""
                  ));
    n_ok++;
  endtask

  virtual task body();
    int unsigned d_lo = trap ? 1 : 4;
    int unsigned d_hi = trap ? 6 : 16;
    e.wait_idle();
    if (tb_lane_clk_pkg::g_probes != NL) begin
      tb_log::error($sformatf(
                    "%0d lane clock probes bound for %0d lanes: the check cannot run",
                    tb_lane_clk_pkg::g_probes,
                    NL
                    ));
      return;
    end
    for (int unsigned l2 = 0; l2 <= 2; l2 += 2) begin
      for (int unsigned d = d_lo; d <= d_hi; d++) begin
        for (int unsigned g = 2; g <= 3; g++) begin
          point(l2, d, g, 0);
          point(l2, d, g, 1);
        end
      end
    end
    tb_log::info($sformatf("cg_flush (%s): %0d of %0d points ran as asked", kind, n_ok, n_points));
  endtask

  virtual function string check();
    if (n_points == 0 || n_ok != n_points) return "not every point ran as asked";
    if (e.host.n_illegal != 0) return $sformatf("%0d illegal-instruction traps", e.host.n_illegal);
    return "";
  endfunction
endclass : test_cg_flush
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
