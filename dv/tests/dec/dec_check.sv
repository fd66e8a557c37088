// Cycle model and field-by-field checker of pip_dec against the reference model.
//
// The expected record of every instruction comes from the C++ reference model's decode and
// operand-shape function over DPI (pip_model_decode_disp), with the model's built-class set
// equal to the one doc/units/dec.rst lists for this release. Comparison rule of that
// document ("Record fields"): the whole record when the model calls the instruction
// RVV-legal (built or not), the whole record when the instruction is not recognized (the
// documented record: raw fields, v0_rd = !vm, everything else 0), and legal alone otherwise.
// Timing (doc/units/dec.rst, "Timing" and kill rule): a two-stage pipeline model; an input of
// cycle t is expected on o_* in cycle t+2, every cycle, unless a kill of cycle t or t+1 named
// its tag or an older one; reset clears both stages.
class dec_check;

  typedef struct {
    bit                 valid;
    pip_pkg::pip_tag_t  tag;
    pip_pkg::pip_disp_t disp;
    pip_pkg::pip_dec_t  exp;
    bit                 full;       // compare the whole record
    bit                 rvv_legal;
    int                 iclass;
  } slot_t;

  virtual dec_if vif;
  int h;
  slot_t s1;
  slot_t s2;
  int unsigned errors;
  // Statistics: records checked, by outcome, and legal records per class
  int unsigned n_checked;
  int unsigned n_legal;
  int unsigned n_rvv_unbuilt;
  int unsigned n_unrec;
  int unsigned n_illegal;
  int unsigned n_killed;
  int unsigned n_legal_cls[16];
  int unsigned n_field_err[string];

  function new(virtual dec_if vif_i, int h_i);
    vif = vif_i;
    h   = h_i;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t dec_check: %s", $time, what);
  endfunction

  // The record the decoder specification gives an instruction it does not recognize
  /* verilator lint_off UNUSEDSIGNAL */  // opcode, funct3, funct6 are not raw fields
  function pip_pkg::pip_dec_t unrec_rec(logic [31:0] bits);
    /* verilator lint_on UNUSEDSIGNAL */
    pip_pkg::pip_dec_t r;
    r       = '0;
    r.vm    = bits[25];
    r.vd    = bits[11:7];
    r.vs1   = bits[19:15];
    r.vs2   = bits[24:20];
    r.v0_rd = !bits[25];
    return r;
  endfunction

  function slot_t predict(pip_pkg::pip_tag_t tag, pip_pkg::pip_disp_t d);
    slot_t s;
    s.valid     = 1'b1;
    s.tag       = tag;
    s.disp      = d;
    s.exp       = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
    s.rvv_legal = pip_model_dpi_pkg::pip_model_dec(h, pip_model_dpi_pkg::DEC_RVV_LEGAL) != 0;
    s.iclass    = int'(pip_model_dpi_pkg::pip_model_dec(h, pip_model_dpi_pkg::DEC_ICLASS));
    s.full      = s.rvv_legal || (s.exp == unrec_rec(d.insn));
    return s;
  endfunction

  function bit killed(pip_pkg::pip_tag_t tag);
    pip_pkg::pip_tag_t age;
    age = tag - vif.kill_tag;
    return vif.kill_valid && (int'(age) < int'(pip_cfg_pkg::IB_DEPTH));
  endfunction

  // Pipeline model update at a rising edge from the inputs of the cycle before it.
  function void edge_update();
    if (!vif.rst_n) begin
      s1.valid = 1'b0;
      s2.valid = 1'b0;
      return;
    end
    if (s2.valid && killed(s2.tag)) n_killed++;  // shown in the kill cycle; IB drops it
    s2 = s1;
    if (s2.valid && killed(s2.tag)) begin
      s2.valid = 1'b0;
      n_killed++;
    end
    s1.valid = 1'b0;
    if (vif.valid) begin
      if (killed(vif.tag)) n_killed++;
      else s1 = predict(vif.tag, vif.disp);
    end
  endfunction

  function string what(slot_t s);
    return $sformatf(
        "insn %08h vill %0d vsew %0d vlmul %0d vl %0d vstart %0d (class %0d, rvv-legal %0d)",
        s.disp.insn,
        s.disp.vtype.vill,
        s.disp.vtype.vsew,
        s.disp.vtype.vlmul,
        s.disp.vl,
        s.disp.vstart,
        s.iclass,
        s.rvv_legal
    );
  endfunction

  function void field(string name, longint got, longint exp, slot_t s);
    if (got == exp) return;
    if (!n_field_err.exists(name)) n_field_err[name] = 0;
    n_field_err[name]++;
    fail($sformatf("%s = %0d, expected %0d: %s", name, got, exp, what(s)));
  endfunction

  // Outputs of the current cycle against the model.
  function void check_outputs();
    pip_pkg::pip_dec_t g;
    pip_pkg::pip_dec_t e;
    if (!vif.rst_n) return;
    if ($isunknown(vif.o_valid)) begin
      fail("o_valid is X");
      return;
    end
    if (vif.o_valid != s2.valid) begin
      fail($sformatf("o_valid %0b, expected %0b (two-cycle pipeline)", vif.o_valid, s2.valid));
      return;
    end
    if (!s2.valid) return;
    n_checked++;
    if (vif.o_tag !== s2.tag) fail($sformatf("o_tag %0d, expected %0d", vif.o_tag, s2.tag));
    g = vif.o_dec;
    e = s2.exp;
    if ($isunknown(g.legal)) begin
      fail($sformatf("legal is X: %s", what(s2)));
      return;
    end
    field("legal", longint'(g.legal), longint'(e.legal), s2);
    if (e.legal) begin
      n_legal++;
      if (s2.iclass >= 0 && s2.iclass < 16) n_legal_cls[s2.iclass]++;
    end else if (s2.rvv_legal) begin
      n_rvv_unbuilt++;
    end else if (s2.full) begin
      n_unrec++;
    end else begin
      n_illegal++;
    end
    if (!s2.full) return;
    if ($isunknown(g)) fail($sformatf("record has X bits: %s", what(s2)));
    field("unit", longint'(g.unit), longint'(e.unit), s2);
    field("op", longint'(g.op), longint'(e.op), s2);
    field("vm", longint'(g.vm), longint'(e.vm), s2);
    field("vd", longint'(g.vd), longint'(e.vd), s2);
    field("vs1", longint'(g.vs1), longint'(e.vs1), s2);
    field("vs2", longint'(g.vs2), longint'(e.vs2), s2);
    field("src1", longint'(g.src1), longint'(e.src1), s2);
    field("vs2_rd", longint'(g.vs2_rd), longint'(e.vs2_rd), s2);
    field("vd_rd", longint'(g.vd_rd), longint'(e.vd_rd), s2);
    field("vd_wr", longint'(g.vd_wr), longint'(e.vd_wr), s2);
    field("vd_mask", longint'(g.vd_mask), longint'(e.vd_mask), s2);
    field("vs1_mask", longint'(g.vs1_mask), longint'(e.vs1_mask), s2);
    field("vs2_mask", longint'(g.vs2_mask), longint'(e.vs2_mask), s2);
    field("v0_rd", longint'(g.v0_rd), longint'(e.v0_rd), s2);
    field("eew_vd", longint'(g.eew_vd), longint'(e.eew_vd), s2);
    field("eew_vs1", longint'(g.eew_vs1), longint'(e.eew_vs1), s2);
    field("eew_vs2", longint'(g.eew_vs2), longint'(e.eew_vs2), s2);
    field("emul_vd", longint'(g.emul_vd), longint'(e.emul_vd), s2);
    field("emul_vs1", longint'(g.emul_vs1), longint'(e.emul_vs1), s2);
    field("emul_vs2", longint'(g.emul_vs2), longint'(e.emul_vs2), s2);
    field("nonseq_vs1", longint'(g.nonseq_vs1), longint'(e.nonseq_vs1), s2);
    field("nonseq_vs2", longint'(g.nonseq_vs2), longint'(e.nonseq_vs2), s2);
    field("evl", longint'(g.evl), longint'(e.evl), s2);
    field("vxsat_wr", longint'(g.vxsat_wr), longint'(e.vxsat_wr), s2);
    field("fp", longint'(g.fp), longint'(e.fp), s2);
    field("xres", longint'(g.xres), longint'(e.xres), s2);
    field("mem_store", longint'(g.mem_store), longint'(e.mem_store), s2);
    field("mem_mop", longint'(g.mem_mop), longint'(e.mem_mop), s2);
    field("mem_umop", longint'(g.mem_umop), longint'(e.mem_umop), s2);
    field("mem_nf", longint'(g.mem_nf), longint'(e.mem_nf), s2);
  endfunction

  function void summary();
    string s;
    s = "";
    foreach (n_field_err[f]) s = {s, $sformatf(" %s:%0d", f, n_field_err[f])};
    $display("dec_check: %0d records (%0d legal, %0d RVV-legal not built, %0d unrecognized,",
             n_checked, n_legal, n_rvv_unbuilt, n_unrec);
    $display("dec_check:   %0d other illegal), %0d killed, %0d errors%s", n_illegal, n_killed,
             errors, (s == "") ? "" : {"; fields:", s});
    $display("dec_check: legal by class: ARITH0 %0d LD_UNIT %0d LD_MASK %0d LD_WHOLE %0d",
             n_legal_cls[0], n_legal_cls[4], n_legal_cls[6], n_legal_cls[7]);
    $display("dec_check:   ST_UNIT %0d ST_MASK %0d ST_WHOLE %0d", n_legal_cls[10], n_legal_cls[11],
             n_legal_cls[12]);
  endfunction
endclass
