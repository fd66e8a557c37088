// test_lsu_dir: base of the top-level directed LSU tests that run a list of short cases, each
// a program of a few instructions, through the model-backed scoreboard. A case must end within
// a bound of cycles (every instruction resolved, committed and completed, no AXI transaction or
// translation outstanding); a case that does not is reported with the host's state and the
// VPU is reset, so that one hang neither ends the test at the watchdog nor hides the cases
// after it. The host dispatches back to back and commits each instruction as soon as it is
// resolved. Helpers: instruction encoders, the snapshot of a memory instruction, page faults
// and SLVERR pages set in the translation agent, the AXI slave and the model together, and
// APB4 register accesses.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_dir extends test_base;
  int unsigned n_case;
  int unsigned n_hang;
  string       hung    = "";  // the first hung cases

  function new();
    super.new();
    name = "lsu_dir";
  endfunction

  virtual function void configure();
    cfg.data_pages = 32;
    cfg.disp_gap_pct = 0;
    cfg.cdly_min = 0;
    cfg.cdly_max = 0;
    cfg.x_dly_min = 1;
    cfg.x_dly_max = 1;
    cfg.lat_min = 2;
    cfg.lat_max = 30;
    cfg.max_cycles = 2000000;
    // A sweep reports every failing case; the scoreboard adds its own errors to each.
    tb_log::max_errors = 400;
  endfunction

  // ---- encoders (RISC-V "V" Vector Extension 1.0, sections 7 and 11 to 16)
  // Strided (mop MOP_STRIDED, rs2 = x11) or indexed (vs2) access of nf fields of eew bytes.
  static function logic [31:0] elem_insn(bit store, logic [1:0] mop, bit vm, int unsigned nf,
                                         int unsigned eew, int vd, int vs2 = 11);
    logic [31:0] i = host_isa::mem_mop(store, mop, vm, vs2, 10, host_isa::mem_width(eew), vd);
    i[31:29] = 3'(nf - 1);
    return i;
  endfunction

  // Unit-stride class access (umop) of nf fields of eew bytes.
  static function logic [31:0] unit_insn(bit store, logic [4:0] umop, bit vm, int unsigned nf,
                                         int unsigned eew, int vd);
    return host_isa::mem(store, nf - 1, vm, umop, 10, host_isa::mem_width(eew), vd);
  endfunction

  // A memory instruction at SEW = sew bytes, LMUL 2^l2, vl, vstart; opa the base, opb the
  // stride.
  function host_item mem_op(host_seq s, string nm, logic [31:0] insn, longint unsigned base,
                            int unsigned sew, int l2, int unsigned vl, longint opb = 0,
                            int unsigned vstart = 0);
    host_item it = s.add_vec(nm, insn, base, 3'($clog2(sew)), host_isa::lmul_enc(l2), vl, vstart);
    it.disp.opb = opb;
    return it;
  endfunction

  // An OP-V instruction at SEW = sew bytes, LMUL 2^l2, vl.
  function host_item op(host_seq s, string nm, logic [31:0] insn, longint unsigned x,
                        int unsigned sew, int l2, int unsigned vl);
    return s.add_vec(nm, insn, x, 3'($clog2(sew)), host_isa::lmul_enc(l2), vl);
  endfunction

  // vmv.v.i vd, imm and vmv.v.x vd, x
  static function logic [31:0] vmv_vi(int vd, int imm);
    return host_isa::opv(pip_isa_pkg::F6_VMERGE, pip_isa_pkg::F3_OPIVI, 1, 0, imm & 31, vd);
  endfunction

  static function logic [31:0] vmv_vx(int vd);
    return host_isa::opv(pip_isa_pkg::F6_VMERGE, pip_isa_pkg::F3_OPIVX, 1, 0, 10, vd);
  endfunction

  // n unit-stride loads (vle8.v v31, e8 m1, vl = VLENB) from b: they shift the LSU queue
  // entries that the instructions after them take.
  function void lead(host_seq s, int unsigned n, longint unsigned b);
    for (int unsigned i = 0; i < n; i++) begin
      void'(mem_op(
          s,
          "vle8.v",
          unit_insn(
              0, pip_isa_pkg::UMOP_UNIT, 1, 1, 1, 31
          ),
          b + 64 * longint'(i),
          1,
          0,
          pip_cfg_pkg::VLEN / 8
      ));
    end
  endfunction

  // ---- system state, in the agents and the model together
  function void set_fault(longint unsigned va);
    longint unsigned vpn = va >> 12;
    e.tbl.fault_ld[vpn] = xlate_table::FAULT_PAGE;
    e.tbl.fault_st[vpn] = xlate_table::FAULT_PAGE;
    e.hooks.set_model_fault(vpn);
  endfunction

  // Every read or write of the 4 KiB page at physical address pa answers resp.
  function void err_page(longint unsigned pa, logic [1:0] resp);
    axi_err_range r = new(pa & ~64'hFFF, (pa & ~64'hFFF) + 4095, resp);
    e.axi.errs.push_back(r);
    pip_model_dpi_pkg::pip_model_add_bus_error(e.h, r.lo, r.hi, int'(r.resp));
  endfunction

  // ---- cases
  // The host's state, for a case that did not end.
  function string host_state();
    string st = $sformatf(
        "%0d dispatched and not committed, %0d committed and not completed, %0d not dispatched",
        e.host.infl.size(),
        e.host.cplq.size(),
        e.host.prog.size()
    );
    if (e.host.infl.size() != 0) begin
      st = {
        st,
        $sformatf(
            "; oldest uncommitted: tag %0d %s, %s",
            e.host.infl[0].tag,
            e.host.infl[0].it.name,
            e.host.infl[0].resolved ? "resolved" : "not resolved"
        )
      };
    end
    return {
      st,
      $sformatf(
          "; AXI reads %0d, writes %0d, translations %0d outstanding; o_mem_idle %0d",
          e.axi.rd_outstanding(),
          e.axi.wr_outstanding(),
          e.xl.outstanding(),
          e.hvif.mem_idle
      )
    };
  endfunction

  // Runs program s as case what: returns 1 when it ended within bound cycles; else the case is
  // reported and the VPU reset.
  task automatic run_case(string what, host_seq s, int unsigned bound, output bit ok);
    longint unsigned start = e.cyc;
    n_case++;
    e.host.load(s);
    ok = 0;
    while (e.cyc < start + longint'(bound)) begin
      e.wait_cycles(1);
      if (e.host.idle() && e.axi.rd_outstanding() == 0 && e.axi.wr_outstanding() == 0 &&
          e.xl.outstanding() == 0) begin
        ok = 1;
        break;
      end
    end
    if (ok) return;
    n_hang++;
    if (n_hang <= 8) hung = {hung, (hung == "") ? "" : "; ", what};
    tb_log::error($sformatf("%s: not ended within %0d cycles: %s", what, bound, host_state()));
    recover();
  endtask

  // Reset after a hung case: the host forgets the rest of its program.
  task automatic recover();
    e.host.prog.delete();
    e.request_reset(4);
    e.wait_cycles(8);
    while (!e.hvif.disp_ready) e.wait_cycles(1);
  endtask

  // ---- APB4 accesses (register map, "Conventions")
  task automatic rd32(logic [11:0] a, output logic [31:0] d);
    apb_item it = new();
    it.write = 0;
    it.addr  = a;
    it.wdata = '0;
    it.strb  = 4'hF;
    it.prot  = 3'd0;
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    d = it.rdata;
    if (it.slverr) tb_log::error($sformatf("APB read of mapped address %h: PSLVERR", a));
  endtask

  task automatic wr32(logic [11:0] a, logic [31:0] d);
    apb_item it = new();
    it.write = 1;
    it.addr  = a;
    it.wdata = d;
    it.strb  = 4'hF;
    it.prot  = 3'd0;
    e.apb.push(it);
    while (!it.done) e.wait_cycles(1);
    if (it.slverr) tb_log::error($sformatf("APB write of mapped address %h: PSLVERR", a));
  endtask

  // 64-bit register: the low half (captures), then the high half.
  task automatic rd64(logic [11:0] a, output longint unsigned v);
    logic [31:0] lo;
    logic [31:0] hi;
    rd32(a, lo);
    rd32(a + 12'd4, hi);
    v = {hi, lo};
  endtask

  // Summary line of a sweep, and its failure reason.
  function string sweep_result(string kind);
    tb_log::info($sformatf("%s: %0d cases, %0d did not end", kind, n_case, n_hang));
    if (n_hang == 0) return "";
    return $sformatf("%s: %0d of %0d cases did not end (first: %s)", kind, n_hang, n_case, hung);
  endfunction
endclass : test_lsu_dir
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
