// valu_ref: expected results of a VALU lane micro-op from the C++ reference model over DPI.
//
// Each micro-op is mapped to the RVV instruction whose element semantics it implements
// (doc/units/valu.rst, "Operations"): the lane word a is lane 0 of EG 0 of vs2 (v8), b that of
// vs1 (v16), ebit the low bits of v0, and the model executes the instruction without commit
// (a probe) with vl = the lane's element count; the expected lane word is lane 0 of EG 0 of the
// written destination (v24). Ops without a .vv form use the equivalent one: RSUB as vsub.vv
// with the operands swapped, MSGT(U) as vmslt(u).vv swapped, MV_SX as vmv.s.x with the scalar.
// Per-element vxsat comes from one probe per element (vstart = e, vl = e + 1).

class valu_ref;

  localparam logic [4:0] VS2 = 5'd8;
  localparam logic [4:0] VS1 = 5'd16;
  localparam logic [4:0] VD = 5'd24;

  int h;
  int unsigned n_probes;

  function new();
    h = pip_model_dpi_pkg::pip_model_new_cfg();
    if (h < 0) $fatal(1, "TEST FAILED: reference model not created");
  endfunction

  function logic [31:0] opv(logic [5:0] f6, logic vm, logic [4:0] vs2, logic [4:0] vs1,
                            logic [2:0] f3);
    return {f6, vm, vs2, vs1, f3, VD, pip_isa_pkg::OPC_OP_V};
  endfunction

  // The RVV instruction of a micro-op; vsew, vlmul, swapped operands, scalar operand and
  // the number of elements of the probe.
  function void map_op(input logic [6:0] op_bits, input logic [1:0] sew, input logic [1:0] a_ext,
                       output logic [31:0] insn, output logic [2:0] vsew, output logic [2:0] vlmul,
                       output bit swap, output pip_pkg::pip_vl_t vl);
    logic [4:0] v1;
    pip_pkg::pip_valu_op_e op;
    op    = pip_pkg::pip_valu_op_e'(op_bits);
    v1    = VS1;
    vsew  = 3'(sew);
    vlmul = pip_isa_pkg::LMUL_1;
    swap  = 1'b0;
    vl    = pip_pkg::pip_vl_t'(8 >> sew);
    case (op)
      pip_pkg::VALU_ADD: insn = opv(pip_isa_pkg::F6_VADD, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SUB: insn = opv(pip_isa_pkg::F6_VSUB, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_RSUB: begin
        insn = opv(pip_isa_pkg::F6_VSUB, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
        swap = 1'b1;
      end
      pip_pkg::VALU_ADC: insn = opv(pip_isa_pkg::F6_VADC, 0, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SBC: insn = opv(pip_isa_pkg::F6_VSBC, 0, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MADC: insn = opv(pip_isa_pkg::F6_VMADC, 0, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSBC: insn = opv(pip_isa_pkg::F6_VMSBC, 0, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_AND: insn = opv(pip_isa_pkg::F6_VAND, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_OR: insn = opv(pip_isa_pkg::F6_VOR, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_XOR: insn = opv(pip_isa_pkg::F6_VXOR, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SLL: insn = opv(pip_isa_pkg::F6_VSLL, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SRL: insn = opv(pip_isa_pkg::F6_VSRL, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SRA: insn = opv(pip_isa_pkg::F6_VSRA, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSEQ: insn = opv(pip_isa_pkg::F6_VMSEQ, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSNE: insn = opv(pip_isa_pkg::F6_VMSNE, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSLTU: insn = opv(pip_isa_pkg::F6_VMSLTU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSLT: insn = opv(pip_isa_pkg::F6_VMSLT, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSLEU: insn = opv(pip_isa_pkg::F6_VMSLEU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSLE: insn = opv(pip_isa_pkg::F6_VMSLE, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MSGTU: begin
        insn = opv(pip_isa_pkg::F6_VMSLTU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
        swap = 1'b1;
      end
      pip_pkg::VALU_MSGT: begin
        insn = opv(pip_isa_pkg::F6_VMSLT, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
        swap = 1'b1;
      end
      pip_pkg::VALU_MINU: insn = opv(pip_isa_pkg::F6_VMINU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MIN: insn = opv(pip_isa_pkg::F6_VMIN, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MAXU: insn = opv(pip_isa_pkg::F6_VMAXU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MAX: insn = opv(pip_isa_pkg::F6_VMAX, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MERGE: insn = opv(pip_isa_pkg::F6_VMERGE, 0, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_WADDU, pip_pkg::VALU_WADD, pip_pkg::VALU_WSUBU, pip_pkg::VALU_WSUB: begin
        logic [5:0] f6;
        case (op)
          pip_pkg::VALU_WADDU:
          f6 = (a_ext != 0) ? pip_isa_pkg::F6_VWADDU : pip_isa_pkg::F6_VWADDU_W;
          pip_pkg::VALU_WADD: f6 = (a_ext != 0) ? pip_isa_pkg::F6_VWADD : pip_isa_pkg::F6_VWADD_W;
          pip_pkg::VALU_WSUBU:
          f6 = (a_ext != 0) ? pip_isa_pkg::F6_VWSUBU : pip_isa_pkg::F6_VWSUBU_W;
          default: f6 = (a_ext != 0) ? pip_isa_pkg::F6_VWSUB : pip_isa_pkg::F6_VWSUB_W;
        endcase
        insn = opv(f6, 1, VS2, v1, pip_isa_pkg::F3_OPMVV);
        vsew = 3'(sew - 1);
      end
      pip_pkg::VALU_ZEXT, pip_pkg::VALU_SEXT: begin
        logic [4:0] sub;
        bit zext;
        zext = op == pip_pkg::VALU_ZEXT;
        case (a_ext)
          2'd1: sub = zext ? pip_isa_pkg::XU_VZEXT_VF2 : pip_isa_pkg::XU_VSEXT_VF2;
          2'd2: sub = zext ? pip_isa_pkg::XU_VZEXT_VF4 : pip_isa_pkg::XU_VSEXT_VF4;
          default: sub = zext ? pip_isa_pkg::XU_VZEXT_VF8 : pip_isa_pkg::XU_VSEXT_VF8;
        endcase
        insn = opv(pip_isa_pkg::F6_VXUNARY0, 1, VS2, sub, pip_isa_pkg::F3_OPMVV);
      end
      pip_pkg::VALU_NSRL, pip_pkg::VALU_NSRA, pip_pkg::VALU_NCLIPU, pip_pkg::VALU_NCLIP: begin
        logic [5:0] f6;
        case (op)
          pip_pkg::VALU_NSRL: f6 = pip_isa_pkg::F6_VNSRL;
          pip_pkg::VALU_NSRA: f6 = pip_isa_pkg::F6_VNSRA;
          pip_pkg::VALU_NCLIPU: f6 = pip_isa_pkg::F6_VNCLIPU;
          default: f6 = pip_isa_pkg::F6_VNCLIP;
        endcase
        insn = opv(f6, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
        vsew = 3'(sew - 1);
      end
      pip_pkg::VALU_SADDU: insn = opv(pip_isa_pkg::F6_VSADDU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SADD: insn = opv(pip_isa_pkg::F6_VSADD, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SSUBU: insn = opv(pip_isa_pkg::F6_VSSUBU, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SSUB: insn = opv(pip_isa_pkg::F6_VSSUB, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_AADDU: insn = opv(pip_isa_pkg::F6_VAADDU, 1, VS2, v1, pip_isa_pkg::F3_OPMVV);
      pip_pkg::VALU_AADD: insn = opv(pip_isa_pkg::F6_VAADD, 1, VS2, v1, pip_isa_pkg::F3_OPMVV);
      pip_pkg::VALU_ASUBU: insn = opv(pip_isa_pkg::F6_VASUBU, 1, VS2, v1, pip_isa_pkg::F3_OPMVV);
      pip_pkg::VALU_ASUB: insn = opv(pip_isa_pkg::F6_VASUB, 1, VS2, v1, pip_isa_pkg::F3_OPMVV);
      pip_pkg::VALU_SSRL: insn = opv(pip_isa_pkg::F6_VSSRL, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_SSRA: insn = opv(pip_isa_pkg::F6_VSSRA, 1, VS2, v1, pip_isa_pkg::F3_OPIVV);
      pip_pkg::VALU_MAND, pip_pkg::VALU_MNAND, pip_pkg::VALU_MANDN, pip_pkg::VALU_MXOR,
      pip_pkg::VALU_MOR, pip_pkg::VALU_MNOR, pip_pkg::VALU_MORN,
      pip_pkg::VALU_MXNOR: begin
        logic [5:0] f6;
        case (op)
          pip_pkg::VALU_MAND: f6 = pip_isa_pkg::F6_VMAND;
          pip_pkg::VALU_MNAND: f6 = pip_isa_pkg::F6_VMNAND;
          pip_pkg::VALU_MANDN: f6 = pip_isa_pkg::F6_VMANDN;
          pip_pkg::VALU_MXOR: f6 = pip_isa_pkg::F6_VMXOR;
          pip_pkg::VALU_MOR: f6 = pip_isa_pkg::F6_VMOR;
          pip_pkg::VALU_MNOR: f6 = pip_isa_pkg::F6_VMNOR;
          pip_pkg::VALU_MORN: f6 = pip_isa_pkg::F6_VMORN;
          default: f6 = pip_isa_pkg::F6_VMXNOR;
        endcase
        insn  = opv(f6, 1, VS2, v1, pip_isa_pkg::F3_OPMVV);
        vsew  = pip_isa_pkg::SEW_8;
        vlmul = pip_isa_pkg::LMUL_8;
        vl    = pip_pkg::pip_vl_t'(64);
      end
      pip_pkg::VALU_ID: begin
        insn  = opv(pip_isa_pkg::F6_VMUNARY0, 1, 5'd0, pip_isa_pkg::MU_VID, pip_isa_pkg::F3_OPMVV);
        vlmul = pip_isa_pkg::LMUL_8;
        vl    = pip_pkg::pip_vl_t'(int'(pip_cfg_pkg::VLEN) >> sew);
      end
      pip_pkg::VALU_MV_SX: begin
        insn = opv(pip_isa_pkg::F6_VRXUNARY0, 1, 5'd0, 5'd1, pip_isa_pkg::F3_OPMVX);
        vl   = pip_pkg::pip_vl_t'(1);
      end
      pip_pkg::VALU_MV_NR: insn = opv(pip_isa_pkg::F6_VSMUL, 1, VS2, 5'd0, pip_isa_pkg::F3_OPIVI);
      default: insn = '0;
    endcase
  endfunction

  function pip_pkg::pip_disp_t disp(logic [31:0] insn, logic [2:0] vsew, logic [2:0] vlmul,
                                    pip_pkg::pip_vl_t vl, pip_pkg::pip_vl_t vstart,
                                    logic [63:0] opa, logic [1:0] vxrm);
    pip_pkg::pip_disp_t d;
    d             = '0;
    d.insn        = insn;
    d.opa         = opa;
    d.vtype.vsew  = vsew;
    d.vtype.vlmul = vlmul;
    d.vl          = vl;
    d.vstart      = vstart;
    d.vxrm        = vxrm;
    d.priv        = 2'd3;
    return d;
  endfunction

  // Runs a probe; returns the value of lane word number `word` of the destination group
  // (64-bit words of the register group in memory order) or fails when it was not written.
  function bit probe(pip_pkg::pip_disp_t d, int word, output logic [63:0] val, output bit sat);
    longint unsigned seq;
    int              nw;
    int              reg_n;
    int              eg;
    int              lane;
    int              words_per_reg;
    n_probes++;
    seq = pip_model_dpi_pkg::pip_model_execute_disp(h, d, 1'b0);
    if (seq != pip_model_dpi_pkg::PIP_MODEL_PROBE) return 1'b0;
    val = 'x;
    sat = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_VXSAT) != 0;
    if (pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP) != 0) return 1'b0;
    words_per_reg = int'(pip_cfg_pkg::VLEN) / 64;
    reg_n = int'(VD) + word / words_per_reg;
    eg = (word % words_per_reg) / int'(pip_cfg_pkg::NLANES);
    lane = word % int'(pip_cfg_pkg::NLANES);
    nw = int'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES));
    for (int i = 0; i < nw; i++) begin
      if (pip_model_dpi_pkg::pip_model_res_write_reg(
              h, seq, i
          ) == reg_n && pip_model_dpi_pkg::pip_model_res_write_eg(
              h, seq, i
          ) == eg) begin
        val = pip_model_dpi_pkg::pip_model_res_write_lane(h, seq, i, lane);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Fills it.exp and it.chk_data from the model; returns 0 when the model refused the
  // mapped instruction (a bench error).
  function bit predict(valu_item it);
    pip_pkg::pip_valu_op_e op;
    logic [31:0] insn;
    logic [2:0] vsew;
    logic [2:0] vlmul;
    bit swap;
    bit sat;
    pip_pkg::pip_vl_t vl;
    int n;
    int w;
    int word;
    logic [63:0] val;
    logic [63:0] opa;
    op = pip_pkg::pip_valu_op_e'(it.req.op);
    n  = 8 >> it.req.sew;
    w  = 8 << it.req.sew;
    map_op(it.req.op, it.req.sew, it.req.a_ext, insn, vsew, vlmul, swap, vl);
    // Register state of the probe: lane 0 of EG 0 of vs2, vs1 and v0
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, int'(VS2), 0, 0, swap ? it.req.b : it.req.a);
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, int'(VS1), 0, 0, swap ? it.req.a : it.req.b);
    pip_model_dpi_pkg::pip_model_set_vreg_word(h, 0, 0, 0, 64'(it.req.ebit));
    opa  = it.req.b;
    word = 0;
    if (op == pip_pkg::VALU_ID) word = int'(it.req.ebase) / n;
    it.exp = '0;
    it.exp.valid = 1'b1;
    it.chk_data = 1'b1;
    if (!probe(disp(insn, vsew, vlmul, vl, '0, opa, it.req.vxrm), word, val, sat)) return 1'b0;
    case (op)
      pip_pkg::VALU_MADC, pip_pkg::VALU_MSBC, pip_pkg::VALU_MSEQ, pip_pkg::VALU_MSNE,
      pip_pkg::VALU_MSLTU, pip_pkg::VALU_MSLT, pip_pkg::VALU_MSLEU, pip_pkg::VALU_MSLE,
      pip_pkg::VALU_MSGTU, pip_pkg::VALU_MSGT: begin
        it.chk_data = 1'b0;
        it.exp.ebit = 8'(val) & pip_valu_pkg::f_slots(it.req.sew);
      end
      pip_pkg::VALU_NSRL, pip_pkg::VALU_NSRA, pip_pkg::VALU_NCLIPU, pip_pkg::VALU_NCLIP:
      it.exp.data = {32'h0, val[31:0]};
      pip_pkg::VALU_MV_SX: begin
        // element 0 from the model; every element is B (doc/units/valu.rst)
        it.exp.data = it.req.b;
        if (((val ^ it.req.b) & ((w == 64) ? '1 : ((64'(1) << w) - 1))) != 0) return 1'b0;
      end
      default: it.exp.data = val;
    endcase
    // Per-element saturation of the ops that can saturate
    if (op inside {pip_pkg::VALU_SADDU, pip_pkg::VALU_SADD, pip_pkg::VALU_SSUBU, pip_pkg::VALU_SSUB,
                   pip_pkg::VALU_NCLIPU, pip_pkg::VALU_NCLIP}) begin
      for (int e = 0; e < n; e++) begin
        if (!probe(
                disp(
                    insn,
                    vsew,
                    vlmul,
                    pip_pkg::pip_vl_t'(e + 1),
                    pip_pkg::pip_vl_t'(e),
                    opa,
                    it.req.vxrm
                ),
                0,
                val,
                sat
            ))
          return 1'b0;
        it.exp.vxsat[e] = sat & it.req.eact[e];
      end
    end
    return 1'b1;
  endfunction
endclass
