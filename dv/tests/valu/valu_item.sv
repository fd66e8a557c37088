// valu_item: one VALU micro-op (the lane request) and the response the reference predicts.
// Checked fields per doc/units/valu.rst: data (all elements; narrowing: [31:0] packed and
// [63:32] zero; compares and carries: not checked), ebit (compare/carry bits, else zero),
// vxsat (per element, restricted to eact), fflags zero, and slots >= 8 >> sew zero.
class valu_item;
  // Filled and read through handles by valu_ref and valu_test, which the linter does not see.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  pip_valu_pkg::pip_fu_req_t req;
  pip_valu_pkg::pip_fu_rsp_t exp;
  bit                        chk_data;  // data is specified for this op
  int unsigned               cycle;  // cycle in which the request was driven
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  function string op_name();
    pip_pkg::pip_valu_op_e op;
    op = pip_pkg::pip_valu_op_e'(req.op);
    return op.name();
  endfunction

  function string describe();
    return $sformatf(
        "%s sew=%0d a_ext=%0d b_ext=%0d a=%h b=%h ebit=%b eact=%b ebase=%0d vxrm=%0d",
        op_name(),
        req.sew,
        req.a_ext,
        req.b_ext,
        req.a,
        req.b,
        req.ebit,
        req.eact,
        req.ebase,
        req.vxrm
    );
  endfunction
endclass
