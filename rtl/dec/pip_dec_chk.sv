// pip_dec_chk: second decoder stage. Turns the recognized encoding and its shape description
// into the final pip_dec_t: element width and EMUL of every operand, effective vl, and the
// legality checks of the RISC-V "V" Vector Extension 1.0 (vtype, vstart, operand widths and
// EMUL, register alignment, destination/source overlap, masked destination v0, FP widths),
// plus the set of built classes, pip_pkg::CLS_BUILT (decoder specification, "Legality",
// "Built classes").
// Combinational; pip_dec registers its output.
module pip_dec_chk
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Recognized encoding (first stage)
    input  logic              i_hit,
    input  pip_dec_t          i_dec,       // unit, op, src1 and flag fields
    input  logic signed [3:0] i_dw_vd,     // log2(EEW / SEW) per operand
    input  logic signed [3:0] i_dw_vs1,
    input  logic signed [3:0] i_dw_vs2,
    input  logic              i_one_vd,    // single-register operand (EMUL = 1)
    input  logic              i_one_vs1,
    input  logic              i_one_vs2,
    input  logic              i_whole,     // vd (and vs2) hold 2^i_nreg_lg registers
    input  logic        [1:0] i_nreg_lg,
    input  logic              i_evl_mask,  // evl = ceil(vl / 8), VLMAX = VLEN / 8
    input  logic              i_novtype,   // does not depend on vtype
    input  logic              i_vstart0,   // vstart must be 0
    input  logic              i_ovl_free,  // no destination overlap rule
    input  logic              i_nov_vs1,   // vd may not overlap vs1
    input  logic              i_nov_vs2,   // vd may not overlap vs2
    input  logic              i_v0_mask,   // mask destination may not be v0 when masked
    input  logic        [3:0] i_sew_ok,    // bit i: vsew = i allowed
    // Instruction fields and snapshot
    input  logic              i_vm,
    input  logic        [4:0] i_vd,
    input  logic        [4:0] i_vs1,
    input  logic        [4:0] i_vs2,
    input  logic              i_vill,
    input  logic        [2:0] i_vsew,
    input  logic        [2:0] i_vlmul,
    input  pip_vl_t           i_vl,
    input  pip_vl_t           i_vstart,
    input  logic        [2:0] i_frm,
    // Final record
    output pip_dec_t          o_dec
);

  // The instruction classes and the built set (CLS_*, CLS_BUILT) are those of pip_pkg.

  localparam int unsigned VLEN_LG = $clog2(VLEN);
  localparam int unsigned NOPD = 3;  // operands: vd, vs1, vs2
  localparam int unsigned OPD_VD = 0;
  localparam int unsigned OPD_VS1 = 1;
  localparam int unsigned OPD_VS2 = 2;

  // ---------------------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------------------
  logic              vm;
  logic signed [4:0] sew_s;  // vsew as a signed value
  logic signed [4:0] lmul_s;  // log2 LMUL, -4 for the reserved encoding
  logic              vtype_ok;

  assign vm = i_vm;
  // A reserved vsew gives EEW 8 for the instructions that do not depend on vtype.
  assign sew_s = i_vsew[2] ? 5'sd0 : $signed({2'b00, i_vsew});
  assign lmul_s = $signed({{2{i_vlmul[2]}}, i_vlmul});
  // Includes the rule that vsetvl applies for fractional LMUL: SEW <= LMUL * ELEN (ELEN = 64).
  assign vtype_ok = !i_vill && !i_vsew[2] && (i_vlmul != pip_isa_pkg::LMUL_RSVD) &&
      (sew_s <= lmul_s + 5'sd3);

  // ---------------------------------------------------------------------------------------
  // Operand shapes
  // ---------------------------------------------------------------------------------------
  logic [NOPD-1:0] opd_acc;  // operand accessed
  logic [NOPD-1:0] opd_mask;  // mask layout
  logic [NOPD-1:0] opd_one;  // one register
  logic [NOPD-1:0] opd_whole;  // whole-register group
  logic signed [3:0] opd_dw[NOPD];
  logic [4:0] opd_reg[NOPD];
  logic signed [4:0] opd_eew[NOPD];  // log2 bytes
  logic signed [4:0] opd_emul[NOPD];  // log2 EMUL
  logic [3:0] opd_nregs[NOPD];  // registers of the group (1 .. 8)
  logic [2:0] opd_ovl_w[NOPD];  // width for the overlap rule: mask = 0
  logic [NOPD-1:0] opd_ok;  // width, EMUL and alignment legal
  logic [3:0] nfields;  // field groups of a segment access
  logic [6:0] vd_span;  // registers written from vd on

  assign opd_acc[OPD_VD]    = i_dec.vd_wr || i_dec.vd_rd;
  assign opd_acc[OPD_VS1]   = (i_dec.src1 == SRC1_VREG);
  assign opd_acc[OPD_VS2]   = i_dec.vs2_rd;
  assign opd_mask[OPD_VD]   = i_dec.vd_mask;
  assign opd_mask[OPD_VS1]  = i_dec.vs1_mask;
  assign opd_mask[OPD_VS2]  = i_dec.vs2_mask;
  assign opd_one[OPD_VD]    = i_one_vd;
  assign opd_one[OPD_VS1]   = i_one_vs1;
  assign opd_one[OPD_VS2]   = i_one_vs2;
  assign opd_whole[OPD_VD]  = i_whole;
  assign opd_whole[OPD_VS1] = 1'b0;
  assign opd_whole[OPD_VS2] = i_whole;
  assign opd_dw[OPD_VD]     = i_dw_vd;
  assign opd_dw[OPD_VS1]    = i_dw_vs1;
  assign opd_dw[OPD_VS2]    = i_dw_vs2;
  assign opd_reg[OPD_VD]    = i_vd;
  assign opd_reg[OPD_VS1]   = i_vs1;
  assign opd_reg[OPD_VS2]   = i_vs2;

  for (genvar g = 0; g < NOPD; g++) begin : gen_opd
    logic [4:0] align_mask;
    always_comb begin
      opd_eew[g] = sew_s + 5'(opd_dw[g]);
      if (opd_mask[g] || opd_one[g]) begin
        opd_emul[g] = 5'sd0;
      end else if (opd_whole[g]) begin
        opd_emul[g] = $signed({3'b000, i_nreg_lg});
      end else begin
        opd_emul[g] = lmul_s + 5'(opd_dw[g]);
      end
    end
    // Groups of EMUL > 1 registers start at a multiple of EMUL.
    always_comb begin
      align_mask   = 5'd0;
      opd_nregs[g] = 4'd1;
      if (opd_emul[g] > 5'sd0 && opd_emul[g] <= 5'sd3) begin
        align_mask   = 5'((1 << opd_emul[g][1:0]) - 1);
        opd_nregs[g] = 4'(1 << opd_emul[g][1:0]);
      end
    end
    assign opd_ovl_w[g] = opd_mask[g] ? 3'd0 : (3'(opd_eew[g][1:0]) + 3'd1);
    assign opd_ok[g] = !opd_acc[g] || opd_mask[g] ||
        ((opd_eew[g] >= 5'sd0) && (opd_eew[g] <= 5'sd3) && (opd_emul[g] >= -5'sd3) &&
         (opd_emul[g] <= 5'sd3) && ((opd_reg[g] & align_mask) == 5'd0));
  end

  // Segment accesses occupy nf + 1 consecutive groups from vd.
  assign nfields = (i_dec.unit == UNIT_LSU && !i_whole) ? (4'(i_dec.mem_nf) + 4'd1) : 4'd1;
  assign vd_span = (opd_emul[OPD_VD] > 5'sd0 && opd_emul[OPD_VD] <= 5'sd3) ?
      (7'(nfields) << opd_emul[OPD_VD][1:0]) : 7'(nfields);

  // ---------------------------------------------------------------------------------------
  // Destination overlap (RVV 1.0 section 5.2) and masked destination v0
  // ---------------------------------------------------------------------------------------
  logic [1:0] ovl_ok;  // index 0: vs1, 1: vs2
  for (genvar g = 0; g < 2; g++) begin : gen_ovl
    localparam int unsigned SRC = (g == 0) ? OPD_VS1 : OPD_VS2;
    logic [6:0] d_lo;
    logic [6:0] d_hi;  // one past the last register
    logic [6:0] s_lo;
    logic [6:0] s_hi;
    logic       overlap;
    logic       nov;
    logic       rule_ok;
    assign d_lo = 7'(opd_reg[OPD_VD]);
    assign d_hi = d_lo + vd_span;
    assign s_lo = 7'(opd_reg[SRC]);
    assign s_hi = s_lo + 7'(opd_nregs[SRC]);
    assign overlap = (s_lo < d_hi) && (d_lo < s_hi);
    assign nov = (g == 0) ? i_nov_vs1 : i_nov_vs2;
    always_comb begin
      if (opd_ovl_w[OPD_VD] == opd_ovl_w[SRC]) begin
        rule_ok = 1'b1;
      end else if (opd_ovl_w[OPD_VD] < opd_ovl_w[SRC]) begin
        // Narrower destination: only in the lowest-numbered part of the source group.
        rule_ok = (d_lo == s_lo);
      end else begin
        // Wider destination: source EMUL >= 1 and in the highest-numbered part.
        rule_ok = (opd_emul[SRC] >= 5'sd0) && (s_hi == d_hi);
      end
    end
    assign ovl_ok[g] = !i_dec.vd_wr || !opd_acc[SRC] || i_ovl_free || !overlap || (!nov && rule_ok);
  end

  logic v0_ok;
  assign v0_ok = vm || !i_dec.vd_wr || (opd_reg[OPD_VD] != 5'd0) ||
      ((i_dec.vd_mask || i_one_vd) && !i_v0_mask);

  logic span_ok;  // the destination group (all segment fields) fits in v0..v31 and 8 registers
  assign span_ok = !opd_acc[OPD_VD] ||
      ((7'(opd_reg[OPD_VD]) + vd_span <= 7'd32) && (vd_span <= 7'd8));

  // ---------------------------------------------------------------------------------------
  // VLMAX, vstart, vl and evl
  // ---------------------------------------------------------------------------------------
  logic signed [5:0] lg_vlmax_vt;  // log2 VLMAX of vtype
  logic signed [5:0] lg_vlmax_in;  // log2 VLMAX of the instruction
  pip_vl_t           vlmax_vt;
  pip_vl_t           vlmax_in;
  logic              vl_ok;
  logic              vstart_ok;
  pip_vl_t           evl;

  assign lg_vlmax_vt = 6'(VLEN_LG) - 6'sd3 - 6'(sew_s) + 6'(lmul_s);
  always_comb begin
    if (i_whole) begin
      lg_vlmax_in = 6'(VLEN_LG) - 6'sd3 - 6'(opd_eew[OPD_VD]) + $signed({4'b0000, i_nreg_lg});
    end else if (i_evl_mask) begin
      lg_vlmax_in = 6'(VLEN_LG) - 6'sd3;
    end else begin
      lg_vlmax_in = lg_vlmax_vt;
    end
  end
  // Out-of-range values only occur with an illegal vtype or width, which fails elsewhere.
  assign vlmax_vt = (lg_vlmax_vt >= 6'sd0 && lg_vlmax_vt <= 6'(VLEN_LG)) ?
      pip_vl_t'(1) << lg_vlmax_vt[$clog2(
      VL_W
  )-1:0] : '0;
  assign vlmax_in = (lg_vlmax_in >= 6'sd0 && lg_vlmax_in <= 6'(VLEN_LG)) ?
      pip_vl_t'(1) << lg_vlmax_in[$clog2(
      VL_W
  )-1:0] : '0;
  assign vl_ok = (i_vl <= vlmax_vt);
  assign vstart_ok = (i_vstart < vlmax_in) && (!i_vstart0 || i_vstart == '0);
  always_comb begin
    if (i_whole) evl = vlmax_in;
    else if (i_evl_mask) evl = pip_vl_t'(((VL_W + 1)'(i_vl) + (VL_W + 1)'(7)) >> 3);
    else evl = i_vl;
  end

  // ---------------------------------------------------------------------------------------
  // Class and legality
  // ---------------------------------------------------------------------------------------
  logic [CLS_W-1:0] cls;
  always_comb begin
    cls = CLS_ARITH0;
    case (i_dec.unit)
      UNIT_ARITH0: cls = CLS_ARITH0;
      UNIT_ARITH1: cls = CLS_ARITH1;
      UNIT_ARITH2: cls = CLS_ARITH2;
      UNIT_PERM:   cls = CLS_PERM;
      default: begin
        if (i_dec.mem_nf != 3'd0 && !i_whole) begin
          if (i_dec.mem_mop == pip_isa_pkg::MOP_UNIT) cls = CLS_SEGMENT;
          else if (i_dec.mem_mop == pip_isa_pkg::MOP_STRIDED) cls = CLS_SEG_STRIDED;
          else cls = CLS_SEG_INDEXED;
        end else if (i_dec.mem_mop == pip_isa_pkg::MOP_UNIT) begin
          if (i_whole) cls = i_dec.mem_store ? CLS_ST_WHOLE : CLS_LD_WHOLE;
          else if (i_evl_mask) cls = i_dec.mem_store ? CLS_ST_MASK : CLS_LD_MASK;
          else if (!i_dec.mem_store && i_dec.mem_umop[4]) cls = CLS_LD_FOF;
          else cls = i_dec.mem_store ? CLS_ST_UNIT : CLS_LD_UNIT;
        end else if (i_dec.mem_mop == pip_isa_pkg::MOP_STRIDED) begin
          cls = i_dec.mem_store ? CLS_ST_STRIDED : CLS_LD_STRIDED;
        end else begin
          cls = i_dec.mem_store ? CLS_ST_INDEXED : CLS_LD_INDEXED;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Rounding mode: an FP instruction that rounds with the dynamic rounding mode is illegal
  // while frm holds a reserved value (5 .. 7) (RISC-V "V" Vector Extension 1.0, section 13;
  // RISC-V unprivileged ISA, "F" chapter, rounding modes). Sign injection, min/max, compares,
  // classify, merges and moves, vfrsqrt7, the exact widening conversions and the
  // round-towards-zero and round-to-odd conversions do not round with frm.
  // ---------------------------------------------------------------------------------------
  logic uses_frm;
  logic frm_ok;

  always_comb begin
    uses_frm = 1'b0;
    case (i_dec.unit)
      UNIT_ARITH1:
      uses_frm = (i_dec.op == MUL_FDIV) || (i_dec.op == MUL_FRDIV) || (i_dec.op == MUL_FSQRT);
      UNIT_ARITH2: begin
        case (i_dec.op)
          FP_REC7, FP_CVT_XU_F, FP_CVT_X_F, FP_CVT_F_XU, FP_CVT_F_X, FP_WCVT_XU_F, FP_WCVT_X_F,
          FP_NCVT_XU_F, FP_NCVT_X_F, FP_NCVT_F_XU, FP_NCVT_F_X, FP_NCVT_F_F:
          uses_frm = 1'b1;
          default: uses_frm = (i_dec.op <= FP_WNMSAC);
        endcase
      end
      UNIT_PERM:
      uses_frm = (i_dec.op == PERM_FREDUSUM) || (i_dec.op == PERM_FREDOSUM) ||
          (i_dec.op == PERM_FWREDUSUM) || (i_dec.op == PERM_FWREDOSUM);
      default: uses_frm = 1'b0;
    endcase
  end

  assign frm_ok = !uses_frm || (i_frm <= 3'd4);

  logic legal;
  assign legal = i_hit && (i_novtype || (vtype_ok && vl_ok && i_sew_ok[i_vsew[1:0]])) &&
      vstart_ok && (&opd_ok) && (&ovl_ok) && v0_ok && span_ok && frm_ok && CLS_BUILT[cls];

  // ---------------------------------------------------------------------------------------
  // Record: operands that are not accessed, and mask-layout operands, report eew = emul = 0.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    o_dec          = i_dec;
    o_dec.legal    = legal;
    o_dec.vm       = vm;
    o_dec.vd       = opd_reg[OPD_VD];
    o_dec.vs1      = opd_reg[OPD_VS1];
    o_dec.vs2      = opd_reg[OPD_VS2];
    o_dec.v0_rd    = !vm;
    o_dec.evl      = i_hit ? evl : '0;
    o_dec.eew_vd   = (opd_acc[OPD_VD] && !opd_mask[OPD_VD]) ? opd_eew[OPD_VD][1:0] : 2'd0;
    o_dec.eew_vs1  = (opd_acc[OPD_VS1] && !opd_mask[OPD_VS1]) ? opd_eew[OPD_VS1][1:0] : 2'd0;
    o_dec.eew_vs2  = (opd_acc[OPD_VS2] && !opd_mask[OPD_VS2]) ? opd_eew[OPD_VS2][1:0] : 2'd0;
    o_dec.emul_vd  = (opd_acc[OPD_VD] && !opd_mask[OPD_VD]) ? opd_emul[OPD_VD][3:0] : 4'sd0;
    o_dec.emul_vs1 = (opd_acc[OPD_VS1] && !opd_mask[OPD_VS1]) ? opd_emul[OPD_VS1][3:0] : 4'sd0;
    o_dec.emul_vs2 = (opd_acc[OPD_VS2] && !opd_mask[OPD_VS2]) ? opd_emul[OPD_VS2][3:0] : 4'sd0;
  end

endmodule : pip_dec_chk
