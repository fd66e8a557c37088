// test_lsu_stop: a masked strided or indexed access that traps in the second pass of its check
// walk, while the walk's address generator has a translation request in flight for a later
// element, must still let every later access resolve (host interface, "Resolution": exactly one
// resolution per dispatched instruction; "Commit": a memory trap commits as partial, completes,
// and the host restarts with vstart = k; LSU specification, "Check walk", "Element address
// generator": a stopped walker drains its request in flight and is then idle).
// One case: vmv.v.i v0, 15 (e32 m1 vl 4: elements 0 to 3 active), then the access at SEW 32,
// LMUL 1, vl 4, base a0 = P + 0xed8, stride 0x52000 (indexed: indices 0, 0x52000, 0xa4000,
// 0xf6000 loaded into v24 first), so that elements 1 and 2 lie on faulting pages: pass 1 meets
// element 1 and waits for v0 while the generator requests element 2's page; pass 2 traps at
// element 1. The host commits the trap (partial), repairs that page and dispatches the access
// again with vstart 1 (it traps at element 2, and so on), with memory latency 10. Kinds: masked
// vsse8.v v23, vssseg8e8.v v16, vlse8.v v23 and vsuxei32.v v23 (index v24). Which cycle the
// stop meets is swept: PRE (0 .. 3) instructions of one EG each in the VALU channel before the
// v0 write delay the cycle in which v0 is final, POST (0 .. 1) independent VALU instructions
// between the v0 write and the access delay its dispatch, and the MMU answers every request
// after XD (1 .. 4) cycles. Each case must end (every trap resolved, committed and completed, the
// access completed after its last restart) within CASE_BOUND cycles; a case that does not is
// reported with its parameters and the VPU is reset. The scoreboard checks every resolution,
// register and memory byte against the reference model; every case must have trapped (the
// stimulus). The test prints, over all cases, how many cycles before the first trap's
// resolution the last translation response came.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_stop extends test_lsu_dir;
  localparam int unsigned NKIND = 4;
  localparam int unsigned CASE_BOUND = 2000;
  localparam longint unsigned STRIDE = 64'h52000;
  int unsigned     pre_max        = 3;
  int unsigned     post_max       = 1;
  int unsigned     xd_max         = 4;
  longint unsigned p_base;
  longint unsigned tab;
  int unsigned     n_notrap;
  // First-trap resolutions of the cases by cycles since the last translation response
  int unsigned     n_by_gap[int];
  longint unsigned last_xrsp;
  bit              trap_seen;

  function new();
    super.new();
    name = "lsu_stop";
  endfunction

  virtual function void configure();
    super.configure();
    cfg.lat_min = 10;
    cfg.lat_max = 10;
    cfg.reorder = 0;
  endfunction

  static function string kind_name(int unsigned k);
    case (k)
      0: return "vsse8.v";
      1: return "vssseg8e8.v";
      2: return "vlse8.v";
      default: return "vsuxei32.v";
    endcase
  endfunction

  virtual function string prepare();
    longint unsigned ix[4] = '{0, STRIDE, 2 * STRIDE, 3 * STRIDE};
    void'($value$plusargs("pre_max=%d", pre_max));
    void'($value$plusargs("post_max=%d", post_max));
    void'($value$plusargs("xd_max=%d", xd_max));
    e.init_data();
    p_base = cfg.data_base + 64'h10000;
    tab = cfg.data_base + 64'h100;
    foreach (ix[i]) begin
      for (int unsigned b = 0; b < 4; b++) begin
        e.hooks.init8(tab + 4 * longint'(i) + longint'(b), 8'(ix[i] >> (8 * b)));
      end
    end
    return "";
  endfunction

  function host_seq make_case(int unsigned k, int unsigned pre, int unsigned post);
    host_seq s = new();
    longint unsigned a0 = p_base + 'hed8;
    if (k == 3) begin
      void'(mem_op(s, "vle32.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 24), tab, 4, 0, 4));
    end
    for (int unsigned i = 0; i < pre; i++) begin
      void'(op(
          s,
          "vadd.vi",
          host_isa::opv(
              pip_isa_pkg::F6_VADD, pip_isa_pkg::F3_OPIVI, 1, 8 + int'(i), 1, 8 + int'(i)
          ),
          0,
          4,
          0,
          4
      ));
    end
    void'(op(s, "vmv.v.i", vmv_vi(0, 15), 0, 4, 0, 4));
    for (int unsigned i = 0; i < post; i++) begin
      void'(op(
          s,
          "vadd.vi",
          host_isa::opv(
              pip_isa_pkg::F6_VADD, pip_isa_pkg::F3_OPIVI, 1, 12 + int'(i), 2, 12 + int'(i)
          ),
          0,
          4,
          0,
          4
      ));
    end
    case (k)
      0:
      void'(mem_op(
          s, kind_name(k), elem_insn(1, pip_isa_pkg::MOP_STRIDED, 0, 1, 1, 23), a0, 4, 0, 4, STRIDE
      ));
      1:
      void'(mem_op(
          s, kind_name(k), elem_insn(1, pip_isa_pkg::MOP_STRIDED, 0, 8, 1, 16), a0, 4, 0, 4, STRIDE
      ));
      2:
      void'(mem_op(
          s, kind_name(k), elem_insn(0, pip_isa_pkg::MOP_STRIDED, 0, 1, 1, 23), a0, 4, 0, 4, STRIDE
      ));
      default:
      void'(mem_op(
          s, kind_name(k), elem_insn(1, pip_isa_pkg::MOP_IDX_UNORD, 0, 1, 4, 23, 24), a0, 4, 0, 4
      ));
    endcase
    return s;
  endfunction

  // Elements 1 and 2 of the case on faulting pages (loads and stores).
  function void set_faults();
    set_fault(p_base + 'hed8 + STRIDE);
    set_fault(p_base + 'hed8 + 2 * STRIDE);
  endfunction

  task automatic monitor();
    forever begin
      @(posedge e.cvif.clk);
      if (!e.cvif.rst_n) continue;
      if (e.xvif.xrsp_valid) last_xrsp = e.cvif.cycle;
      if (e.hvif.resol_valid && e.hvif.resol.kind == pip_pkg::RESOL_TRAP && !trap_seen) begin
        int d = int'(e.cvif.cycle - last_xrsp);
        trap_seen = 1;
        if (!n_by_gap.exists(d)) n_by_gap[d] = 0;
        n_by_gap[d]++;
      end
    end
  endtask

  virtual task body();
    fork
      monitor();
    join_none
    for (int unsigned xd = 1; xd <= xd_max; xd++) begin
      cfg.x_dly_min = xd;
      cfg.x_dly_max = xd;
      for (int unsigned k = 0; k < NKIND; k++) begin
        for (int unsigned pre = 0; pre <= pre_max; pre++) begin
          for (int unsigned post = 0; post <= post_max; post++) begin
            bit ok;
            string what = $sformatf(
                "%s, %0d before and %0d after the v0 write, MMU latency %0d",
                kind_name(
                    k
                ),
                pre,
                post,
                xd
            );
            set_faults();
            trap_seen = 0;
            run_case(what, make_case(k, pre, post), CASE_BOUND, ok);
            if (!trap_seen) begin
              n_notrap++;
              tb_log::error($sformatf("%s: no trap resolution (the stimulus did not occur)", what));
            end
          end
        end
      end
    end
    e.wait_idle();
  endtask

  virtual function string check();
    string h = "lsu_stop: first trap resolutions by cycles after the last translation response:";
    int d;
    if (n_by_gap.first(d) != 0) begin
      do h = {h, $sformatf(" %0d:%0d", d, n_by_gap[d])}; while (n_by_gap.next(d) != 0);
    end
    tb_log::info(h);
    if (n_notrap != 0) return $sformatf("%0d cases without a trap", n_notrap);
    return sweep_result("lsu_stop");
  endfunction
endclass : test_lsu_stop
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
