// test_fred_noact: vfredmin.vs and vfredmax.vs without an active element, checked against the
// values the specification gives, not only against the reference model. RISC-V "V" Vector
// Extension 1.0, section 14.3 (max and min reductions): "If no elements are active, the scalar
// in vs1[0] is simply copied to the destination register, without canonicalizing NaN values
// and without setting any exception flags"; section 14 (reductions): "If vl=0, no operation
// is performed and the destination register is not updated". At SEW 32 and SEW 64, LMUL 1:
// - masked under v0 = 0 (vmv.v.i v0, 0), vl = min(4, VLMAX): vd[0] = vs1[0] bit for bit, for
//   vs1[0] a quiet NaN (all ones) and a signalling NaN (0x7f800001, 0x7ff0000000000001), both
//   operations, tail undisturbed and tail agnostic; fflags 0;
// - vl = 0, unmasked: vd unchanged (element 0 included), fflags 0;
// - control, unmasked, vl = 1 (element 0 of vs2, 1.0, active): vd[0] = 1.0 (RISC-V minimum
//   and maximum return the non-NaN operand), fflags NV for the signalling NaN, 0 for the quiet
//   one.
// The destinations are loaded with random data first; each is stored (vse, VLMAX) after its
// reduction and the stored bytes are compared with the expected register: element 0 as above,
// the other elements their old values (tail undisturbed), or their old values or all ones
// (tail agnostic, section 3.4.3), the whole register unchanged for vl = 0. fflags are those of
// each reduction's completion. The scoreboard also checks every VRF write, completion and the
// final memory against the reference model.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_fred_noact extends test_base;
  localparam int unsigned VB = pip_cfg_pkg::VLEN / 8;  // bytes per register
  localparam logic [5:0] F6_VFREDMIN = 6'b000101;
  localparam logic [5:0] F6_VFREDMAX = 6'b000111;
  localparam logic [5:0] F6_VMV = 6'b010111;
  localparam logic [4:0] FF_NV = 5'b10000;  // fflags: NV DZ OF UF NX
  localparam int R_QNAN = 1;  // vs1 with a quiet NaN in element 0
  localparam int R_SNAN = 2;  // vs1 with a signalling NaN in element 0
  localparam int R_ONE = 4;  // vs2: 1.0 in every element
  localparam int R_VD0 = 8;  // first destination

  // One reduction with its expected result.
  typedef struct {
    string           what;
    int unsigned     prog_pos;  // position in the program (= completion order)
    int unsigned     sew_b;     // element bytes
    int unsigned     vd;
    bit              vta;
    bit              no_write;  // vl = 0: the register is unchanged
    logic [63:0]     elem0;     // expected element 0 (low sew_b bytes)
    logic [4:0]      fflags;
    longint unsigned old_at;    // the bytes vd was loaded from
    longint unsigned dump_at;   // the bytes vd is stored to
  } red_t;

  host_seq s;
  red_t reds[$];
  int unsigned n_items;
  // Completions in order (fflags), sampled at the falling edge
  logic [4:0] cpl_ff[$];
  int unsigned n_checked;

  function new();
    super.new();
    name = "fred_noact";
  endfunction

  virtual function void configure();
    cfg.lat_min = 20;
    cfg.lat_max = 40;
  endfunction

  local function void put(longint unsigned a, int unsigned nb, logic [63:0] v);
    for (int unsigned j = 0; j < nb; j++) e.hooks.init8(a + longint'(j), v[8*j+:8]);
  endfunction

  local function logic [31:0] ld(int unsigned eb, int vd);
    return host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eb), vd);
  endfunction

  local function logic [31:0] st(int unsigned eb, int vd);
    return host_isa::mem(1, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eb), vd);
  endfunction

  local function void add(string nm, logic [31:0] insn, logic [63:0] opa, logic [2:0] sew,
                          int unsigned vl, bit vta = 0);
    void'(s.add_vec(nm, insn, opa, sew, pip_isa_pkg::LMUL_1, vl, 0, 0, vta));
    n_items++;
  endfunction

  // The program of one SEW: operands, destinations loaded, reductions, destinations stored.
  local function void sew_part(logic [2:0] sew, longint unsigned base);
    int unsigned eb = 1 << (int'(sew));
    int unsigned vlm = host_isa::vlmax(sew, pip_isa_pkg::LMUL_1);
    int unsigned vl4 = (vlm < 4) ? vlm : 4;
    logic [63:0] qnan = (eb == 4) ? 64'hFFFF_FFFF : '1;
    logic [63:0] snan = (eb == 4) ? 64'h7F80_0001 : 64'h7FF0_0000_0000_0001;
    logic [63:0] one = (eb == 4) ? 64'h3F80_0000 : 64'h3FF0_0000_0000_0000;
    longint unsigned a_q = base;
    longint unsigned a_s = base + longint'(VB);
    longint unsigned a_one = base + longint'(2 * VB);
    longint unsigned a_old = base + longint'(4 * VB);  // 16 registers of old destination values
    longint unsigned a_dump = base + longint'(24 * VB);  // 16 stored destinations
    int unsigned nd = 0;
    // vs1 blocks: element 0 a NaN, the other elements random (init_data); vs2: 1.0 everywhere.
    put(a_q, eb, qnan);
    put(a_s, eb, snan);
    for (int unsigned i = 0; i < vlm; i++) put(a_one + longint'(i * eb), eb, one);
    add("vle (quiet NaN in element 0)", ld(eb, R_QNAN), a_q, sew, vlm);
    add("vle (signalling NaN in element 0)", ld(eb, R_SNAN), a_s, sew, vlm);
    add("vle (1.0)", ld(eb, R_ONE), a_one, sew, vlm);
    for (int unsigned d = 0; d < 16; d++) begin
      add("vle (old destination)", ld(eb, R_VD0 + int'(d)), a_old + longint'(d * VB), sew, vlm);
    end
    // v0 = 0: no element active
    add("vmv.v.i v0, 0", host_isa::opv(F6_VMV, pip_isa_pkg::F3_OPIVI, 1, 0, 0, 0), 0,
        pip_isa_pkg::SEW_8, host_isa::vlmax(pip_isa_pkg::SEW_8, pip_isa_pkg::LMUL_1));
    for (int k = 0; k < 2; k++) begin
      logic [5:0] f6 = (k == 0) ? F6_VFREDMIN : F6_VFREDMAX;
      string op = (k == 0) ? "vfredmin.vs" : "vfredmax.vs";
      for (int n = 0; n < 2; n++) begin
        int vs1 = (n == 0) ? R_QNAN : R_SNAN;
        logic [63:0] nan = (n == 0) ? qnan : snan;
        string nn = (n == 0) ? "quiet NaN" : "signalling NaN";
        // masked, no element active, tail undisturbed and agnostic: vd[0] = vs1[0], no flag
        for (int ta = 0; ta < 2; ta++) begin
          add_red($sformatf(
                  "%s SEW %0d, v0 = 0, vl %0d, vta %0d, vs1[0] %s", op, 8 * eb, vl4, ta, nn), f6, 0,
                  vs1, sew, vl4, ta[0], 0, nan, 5'b0, a_old, a_dump, nd);
        end
        // vl = 0: vd not updated, no flag
        add_red($sformatf("%s SEW %0d, vl 0, vs1[0] %s", op, 8 * eb, nn), f6, 1, vs1, sew, 0, 0, 1,
                0, 5'b0, a_old, a_dump, nd);
        // control: element 0 active (1.0), vd[0] = 1.0; NV for a signalling NaN operand
        add_red($sformatf("%s SEW %0d, vl 1, vs1[0] %s (control)", op, 8 * eb, nn), f6, 1, vs1, sew,
                1, 0, 0, one, (n == 0) ? 5'b0 : FF_NV, a_old, a_dump, nd);
      end
    end
    for (int unsigned d = 0; d < nd; d++) begin
      add("vse (destination)", st(eb, R_VD0 + int'(d)), a_dump + longint'(d * VB), sew, vlm);
    end
  endfunction

  local function void add_red(string what, logic [5:0] f6, bit vm, int vs1, logic [2:0] sew,
                              int unsigned vl, bit vta, bit no_write, logic [63:0] elem0,
                              logic [4:0] ff, longint unsigned a_old, longint unsigned a_dump,
                              ref int unsigned nd);
    red_t r;
    r.what = what;
    r.prog_pos = n_items;
    r.sew_b = 1 << int'(sew);
    r.vd = R_VD0 + nd;
    r.vta = vta;
    r.no_write = no_write;
    r.elem0 = elem0;
    r.fflags = ff;
    r.old_at = a_old + longint'(nd * VB);
    r.dump_at = a_dump + longint'(nd * VB);
    add(what, host_isa::opv(f6, pip_isa_pkg::F3_OPFVV, vm, R_ONE, vs1, int'(r.vd)), 0, sew, vl,
        vta);
    reds.push_back(r);
    nd++;
  endfunction

  virtual function string prepare();
    s = new();
    n_items = 0;
    e.init_data();
    sew_part(pip_isa_pkg::SEW_32, cfg.data_base);
    sew_part(pip_isa_pkg::SEW_64, cfg.data_base + 64'h4000);
    e.host.load(s);
    return "";
  endfunction

  task automatic watch_cpl();
    forever begin
      @(negedge e.cvif.clk);
      if (e.cvif.rst_n === 1'b1 && e.hvif.cpl_valid === 1'b1) cpl_ff.push_back(e.hvif.cpl.fflags);
    end
  endtask

  local function logic [63:0] mem_elem(longint unsigned a, int unsigned nb);
    logic [63:0] v = '0;
    for (int unsigned j = 0; j < nb; j++) v[8*j+:8] = e.mem.read8(a + longint'(j));
    return v;
  endfunction

  local function void check_red(red_t r);
    int unsigned ne = VB / r.sew_b;
    logic [63:0] ones = (r.sew_b == 8) ? '1 : 64'hFFFF_FFFF;
    n_checked++;
    if (r.prog_pos >= cpl_ff.size()) begin
      tb_log::error($sformatf("%s: no completion", r.what));
    end else if (cpl_ff[r.prog_pos] != r.fflags) begin
      tb_log::error($sformatf("%s: fflags %b, expected %b", r.what, cpl_ff[r.prog_pos], r.fflags));
    end
    for (int unsigned i = 0; i < ne; i++) begin
      logic [63:0] old = mem_elem(r.old_at + longint'(i * r.sew_b), r.sew_b);
      logic [63:0] got = mem_elem(r.dump_at + longint'(i * r.sew_b), r.sew_b);
      if (i == 0 && !r.no_write) begin
        if (got != r.elem0) begin
          tb_log::error($sformatf("%s: vd[0] %h, expected %h", r.what, got, r.elem0));
        end
      end else if (r.no_write || !r.vta) begin
        if (got != old) begin
          tb_log::error($sformatf("%s: vd[%0d] %h, expected the old value %h", r.what, i, got, old
                        ));
        end
      end else if (got != old && got != ones) begin
        tb_log::error(
            $sformatf(
            "%s: tail vd[%0d] %h, expected the old value %h or all ones", r.what, i, got, old));
      end
    end
  endfunction

  virtual task body();
    fork
      watch_cpl();
    join_none
    e.wait_idle();
    if (cpl_ff.size() != n_items) begin
      tb_log::error($sformatf("%0d completions for %0d instructions", cpl_ff.size(), n_items));
    end
    foreach (reds[i]) check_red(reds[i]);
    tb_log::info($sformatf("fred_noact: %0d reductions checked against the specification", n_checked
                 ));
  endtask

  virtual function string check();
    if (e.host.n_illegal != 0) return $sformatf("%0d illegal-instruction traps", e.host.n_illegal);
    return "";
  endfunction
endclass : test_fred_noact
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
