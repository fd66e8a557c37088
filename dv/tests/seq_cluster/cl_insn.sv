// cl_insn: one issued instruction of the cluster channels' bench: seq_insn's record (dispatch,
// decode, scoreboard entry, expected EG words, observed progress) plus the channel, the fflags
// the reference model accrues for it and the OR of the fflags of its tokens, and the vector
// registers it reads or writes (so that the bench never reseeds a register in use).
class cl_insn extends seq_insn;
  // Written and read through handles by cl_test, which the linter does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  int unsigned ch;
  bit [4:0] exp_fflags;
  bit [4:0] fflags_seen;  // 2-state: starts at 0
  bit [31:0] regs;  // bit r: register r is read or written
  // Hazard ranges and progress pointers (cl_sb): write range and three read ranges (roles
  // vs2, vs1, vs3) in VRF words; v0 flags
  sb_range rg = new();
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  function string op_name();
    pip_pkg::pip_mul_op_e m;
    pip_pkg::pip_fp_op_e  f;
    m = pip_pkg::pip_mul_op_e'(dec.op);
    f = pip_pkg::pip_fp_op_e'(dec.op);
    return (ch == 1) ? m.name() : f.name();
  endfunction

  // Registers of an operand group starting at r with log2 EMUL emul (mask layout: one).
  static function logic [31:0] group(logic [4:0] r, logic signed [3:0] emul, bit mask);
    int unsigned n;
    n = (mask || emul <= 0) ? 1 : (1 << emul);
    return 32'(((64'(1) << n) - 1) << r);
  endfunction

  function void set_regs();
    regs = group(dec.vd, dec.emul_vd, dec.vd_mask);
    if (dec.vs2_rd) regs |= group(dec.vs2, dec.emul_vs2, dec.vs2_mask);
    if (dec.src1 == pip_pkg::SRC1_VREG) regs |= group(dec.vs1, dec.emul_vs1, dec.vs1_mask);
    if (!dec.vm) regs[0] = 1'b1;
  endfunction

  function string describe();
    return {
      $sformatf(
          "%s insn %h sew %0d lmul %0d vl %0d vstart %0d vm %0d vta %0d vma %0d",
          op_name(),
          d.insn,
          d.vtype.vsew,
          d.vtype.vlmul,
          d.vl,
          d.vstart,
          dec.vm,
          d.vtype.vta,
          d.vtype.vma
      ),
      $sformatf(
          " frm %0d vxrm %0d vd %0d vs2 %0d vs1 %0d opa %h",
          d.frm,
          d.vxrm,
          dec.vd,
          dec.vs2,
          dec.vs1,
          d.opa
      )
    };
  endfunction
endclass
