// pip_dec_valu: recognizes the ARITH0 (VALU) encodings of OP-V and gives their operation and
// operand shapes (decoder specification, "ARITH0").
// Combinational, first decoder stage. o_hit is high for exactly the encodings of the table;
// the other outputs are meaningful only while o_hit is high. Shapes are given as width factors
// relative to SEW (o_dw_*: log2 of EEW / SEW); pip_dec_chk turns them into EEW and EMUL.
// o_dec fills the unit, op, src1 and flag fields of pip_dec_t; the raw fields, eew/emul, evl and
// legal are filled by pip_dec_chk.
module pip_dec_valu
  import pip_pkg::*;
  import pip_isa_pkg::*;
(
    // Instruction bits (the whole word; fields a class does not need stay unused)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [31:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    // Recognition and record fields
    output logic               o_hit,
    output pip_dec_t           o_dec,
    // Operand shapes: log2(EEW / SEW) and single-register operands
    output logic signed [ 3:0] o_dw_vd,
    output logic signed [ 3:0] o_dw_vs2,
    output logic               o_one_vd,
    // Whole-register move: vd and vs2 hold 2^o_nreg_lg registers (vmv<nr>r.v)
    output logic               o_whole,
    output logic        [ 1:0] o_nreg_lg,
    output logic               o_novtype
);

  logic [5:0] funct6;
  logic [2:0] funct3;
  logic [4:0] vs1_f;
  logic [4:0] vs2_f;
  logic       vm;
  logic       is_opv;
  logic       f_vv;  // OPIVV or OPMVV
  logic       f_vx;  // OPIVX or OPMVX
  logic       f_vi;  // OPIVI
  logic       f_opi;
  logic       f_opm;

  assign funct6 = i_insn[31:26];
  assign vm     = i_insn[25];
  assign vs2_f  = i_insn[24:20];
  assign vs1_f  = i_insn[19:15];
  assign funct3 = i_insn[14:12];
  assign is_opv = (i_insn[6:0] == OPC_OP_V);
  assign f_opi  = is_opv && (funct3 == F3_OPIVV || funct3 == F3_OPIVX || funct3 == F3_OPIVI);
  assign f_opm  = is_opv && (funct3 == F3_OPMVV || funct3 == F3_OPMVX);
  assign f_vv   = (funct3 == F3_OPIVV) || (funct3 == F3_OPMVV);
  assign f_vx   = (funct3 == F3_OPIVX) || (funct3 == F3_OPMVX);
  assign f_vi   = (funct3 == F3_OPIVI);

  // Operation and the forms that exist for it.
  always_comb begin
    pip_valu_op_e op;
    o_hit        = 1'b0;
    op           = VALU_ADD;
    o_dw_vd      = 4'sd0;
    o_dw_vs2     = 4'sd0;
    o_one_vd     = 1'b0;
    o_whole      = 1'b0;
    o_nreg_lg    = 2'd0;
    o_novtype    = 1'b0;
    o_dec        = '0;
    o_dec.unit   = UNIT_ARITH0;
    o_dec.vs2_rd = 1'b1;
    o_dec.vd_wr  = 1'b1;
    o_dec.src1   = f_vv ? SRC1_VREG : (f_vx ? SRC1_XREG : SRC1_IMM);
    if (f_opi) begin
      case (funct6)
        F6_VADD: begin
          o_hit = 1'b1;
          op = VALU_ADD;
        end
        F6_VSUB: begin
          o_hit = !f_vi;
          op = VALU_SUB;
        end
        F6_VRSUB: begin
          o_hit = !f_vv;
          op = VALU_RSUB;
        end
        F6_VMINU: begin
          o_hit = !f_vi;
          op = VALU_MINU;
        end
        F6_VMIN: begin
          o_hit = !f_vi;
          op = VALU_MIN;
        end
        F6_VMAXU: begin
          o_hit = !f_vi;
          op = VALU_MAXU;
        end
        F6_VMAX: begin
          o_hit = !f_vi;
          op = VALU_MAX;
        end
        F6_VAND: begin
          o_hit = 1'b1;
          op = VALU_AND;
        end
        F6_VOR: begin
          o_hit = 1'b1;
          op = VALU_OR;
        end
        F6_VXOR: begin
          o_hit = 1'b1;
          op = VALU_XOR;
        end
        F6_VADC: begin
          o_hit = !vm;
          op = VALU_ADC;
        end
        F6_VSBC: begin
          o_hit = !vm && !f_vi;
          op = VALU_SBC;
        end
        F6_VMADC: begin
          o_hit = 1'b1;
          op = VALU_MADC;
          o_dec.vd_mask = 1'b1;
        end
        F6_VMSBC: begin
          o_hit = !f_vi;
          op = VALU_MSBC;
          o_dec.vd_mask = 1'b1;
        end
        F6_VMERGE: begin
          // vm = 1 is vmv.v.v/x/i: vs2 must be encoded as v0 and is not read.
          o_hit = !vm || (vs2_f == 5'd0);
          op = VALU_MERGE;
          o_dec.vs2_rd = !vm;
        end
        F6_VMSEQ, F6_VMSNE, F6_VMSLEU, F6_VMSLE, F6_VMSLTU, F6_VMSLT, F6_VMSGTU, F6_VMSGT: begin
          o_dec.vd_mask = 1'b1;
          case (funct6)
            F6_VMSEQ: begin
              o_hit = 1'b1;
              op = VALU_MSEQ;
            end
            F6_VMSNE: begin
              o_hit = 1'b1;
              op = VALU_MSNE;
            end
            F6_VMSLEU: begin
              o_hit = 1'b1;
              op = VALU_MSLEU;
            end
            F6_VMSLE: begin
              o_hit = 1'b1;
              op = VALU_MSLE;
            end
            F6_VMSLTU: begin
              o_hit = !f_vi;
              op = VALU_MSLTU;
            end
            F6_VMSLT: begin
              o_hit = !f_vi;
              op = VALU_MSLT;
            end
            F6_VMSGTU: begin
              o_hit = !f_vv;
              op = VALU_MSGTU;
            end
            default: begin
              o_hit = !f_vv;
              op = VALU_MSGT;
            end
          endcase
        end
        F6_VSADDU: begin
          o_hit = 1'b1;
          op = VALU_SADDU;
          o_dec.vxsat_wr = 1'b1;
        end
        F6_VSADD: begin
          o_hit = 1'b1;
          op = VALU_SADD;
          o_dec.vxsat_wr = 1'b1;
        end
        F6_VSSUBU: begin
          o_hit = !f_vi;
          op = VALU_SSUBU;
          o_dec.vxsat_wr = 1'b1;
        end
        F6_VSSUB: begin
          o_hit = !f_vi;
          op = VALU_SSUB;
          o_dec.vxsat_wr = 1'b1;
        end
        F6_VSLL: begin
          o_hit = 1'b1;
          op = VALU_SLL;
        end
        F6_VSRL: begin
          o_hit = 1'b1;
          op = VALU_SRL;
        end
        F6_VSRA: begin
          o_hit = 1'b1;
          op = VALU_SRA;
        end
        F6_VSSRL: begin
          o_hit = 1'b1;
          op = VALU_SSRL;
        end
        F6_VSSRA: begin
          o_hit = 1'b1;
          op = VALU_SSRA;
        end
        F6_VNSRL, F6_VNSRA, F6_VNCLIPU, F6_VNCLIP: begin
          o_hit = 1'b1;
          o_dw_vs2 = 4'sd1;
          case (funct6)
            F6_VNSRL: op = VALU_NSRL;
            F6_VNSRA: op = VALU_NSRA;
            F6_VNCLIPU: begin
              op = VALU_NCLIPU;
              o_dec.vxsat_wr = 1'b1;
            end
            default: begin
              op = VALU_NCLIP;
              o_dec.vxsat_wr = 1'b1;
            end
          endcase
        end
        F6_VSMUL: begin
          // OPIVI with this funct6 is vmv<nr>r.v; the immediate field holds nr - 1.
          if (f_vi) begin
            o_hit = vm && (vs1_f == 5'd0 || vs1_f == 5'd1 || vs1_f == 5'd3 || vs1_f == 5'd7);
            op = VALU_MV_NR;
            o_dec.src1 = SRC1_NONE;
            o_whole = 1'b1;
            o_novtype = 1'b1;
            // nr - 1 is 0, 1, 3 or 7: log2(nr) is the number of ones in the low bits.
            o_nreg_lg = 2'(vs1_f[0]) + 2'(vs1_f[1]) + 2'(vs1_f[2]);
          end
        end
        default: o_hit = 1'b0;
      endcase
    end else if (f_opm) begin
      case (funct6)
        F6_VAADDU: begin
          o_hit = 1'b1;
          op = VALU_AADDU;
        end
        F6_VAADD: begin
          o_hit = 1'b1;
          op = VALU_AADD;
        end
        F6_VASUBU: begin
          o_hit = 1'b1;
          op = VALU_ASUBU;
        end
        F6_VASUB: begin
          o_hit = 1'b1;
          op = VALU_ASUB;
        end
        F6_VXUNARY0: begin
          o_dec.src1 = SRC1_NONE;
          o_hit = f_vv;
          case (vs1_f)
            XU_VZEXT_VF2: begin
              op = VALU_ZEXT;
              o_dw_vs2 = -4'sd1;
            end
            XU_VSEXT_VF2: begin
              op = VALU_SEXT;
              o_dw_vs2 = -4'sd1;
            end
            XU_VZEXT_VF4: begin
              op = VALU_ZEXT;
              o_dw_vs2 = -4'sd2;
            end
            XU_VSEXT_VF4: begin
              op = VALU_SEXT;
              o_dw_vs2 = -4'sd2;
            end
            XU_VZEXT_VF8: begin
              op = VALU_ZEXT;
              o_dw_vs2 = -4'sd3;
            end
            XU_VSEXT_VF8: begin
              op = VALU_SEXT;
              o_dw_vs2 = -4'sd3;
            end
            default: o_hit = 1'b0;
          endcase
        end
        F6_VMUNARY0: begin
          // Only vid.v belongs to the VALU; the other sub-codes are PERM instructions.
          o_hit = f_vv && (vs1_f == MU_VID) && (vs2_f == 5'd0);
          op = VALU_ID;
          o_dec.src1 = SRC1_NONE;
          o_dec.vs2_rd = 1'b0;
        end
        F6_VRXUNARY0: begin
          // OPMVX: vmv.s.x (vs2 encoded as v0, unmasked). OPMVV is a PERM instruction.
          o_hit = f_vx && vm && (vs2_f == 5'd0);
          op = VALU_MV_SX;
          o_dec.vs2_rd = 1'b0;
          o_one_vd = 1'b1;
        end
        F6_VMANDN, F6_VMAND, F6_VMOR, F6_VMXOR, F6_VMORN, F6_VMNAND, F6_VMNOR, F6_VMXNOR: begin
          o_hit = f_vv && vm;
          o_dec.vd_mask = 1'b1;
          o_dec.vs1_mask = 1'b1;
          o_dec.vs2_mask = 1'b1;
          case (funct6)
            F6_VMANDN: op = VALU_MANDN;
            F6_VMAND:  op = VALU_MAND;
            F6_VMOR:   op = VALU_MOR;
            F6_VMXOR:  op = VALU_MXOR;
            F6_VMORN:  op = VALU_MORN;
            F6_VMNAND: op = VALU_MNAND;
            F6_VMNOR:  op = VALU_MNOR;
            default:   op = VALU_MXNOR;
          endcase
        end
        F6_VWADDU, F6_VWADD, F6_VWSUBU, F6_VWSUB: begin
          o_hit   = 1'b1;
          o_dw_vd = 4'sd1;
          case (funct6)
            F6_VWADDU: op = VALU_WADDU;
            F6_VWADD:  op = VALU_WADD;
            F6_VWSUBU: op = VALU_WSUBU;
            default:   op = VALU_WSUB;
          endcase
        end
        F6_VWADDU_W, F6_VWADD_W, F6_VWSUBU_W, F6_VWSUB_W: begin
          o_hit = 1'b1;
          o_dw_vd = 4'sd1;
          o_dw_vs2 = 4'sd1;
          case (funct6)
            F6_VWADDU_W: op = VALU_WADDU;
            F6_VWADD_W:  op = VALU_WADD;
            F6_VWSUBU_W: op = VALU_WSUBU;
            default:     op = VALU_WSUB;
          endcase
        end
        default: o_hit = 1'b0;
      endcase
    end
    o_dec.op = 7'(op);
  end

endmodule : pip_dec_valu
