// pip_perm_desc: instruction descriptor of the permute and reduction unit (the PERM
// specification, "Instruction acceptance and descriptor").
// Function: from an issued PERM instruction, the datapath, element widths, EG ranges, vlmax,
//   the slide rotation and source EG offset, the gather index shape and scalar index decode,
//   the scalar of the one-element slides and the first step phase.
// Latency: combinational (acceptance cycle); the result is registered in the instruction
//   queue. The wide OFFSET and index compares reduce to an OR of the bits at or above
//   log2(VLEN) and a VL_W-bit compare. The clock, reset and valid serve the assertions only.
module pip_perm_desc
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock, reset and issue valid (assertions only)
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_valid,
    // Issued instruction
    /* verilator lint_off UNUSEDSIGNAL */
    input  pip_iss_t      i_iss,
    /* verilator lint_on UNUSEDSIGNAL */
    // Descriptor
    output pip_perm_ins_t o_ins
);

  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned T_W = OFF_W + 6;  // element index times element bytes, with margin
  localparam logic [XLEN-1:0] CANON_NAN32 = 64'h0000_0000_7fc0_0000;

  pip_perm_op_e              op;
  logic          [      1:0] sew;
  logic          [      2:0] vlmul;
  logic                      is_slide;
  logic                      is_red;
  logic                      is_mword;  // steps over mask words
  logic                      vl_zero;
  logic          [OFF_W-1:0] vl;
  logic          [OFF_W-1:0] vstart;
  logic          [OFF_W-1:0] vlmax;
  logic          [ XLEN-1:0] off64;  // OFFSET or scalar index
  logic                      off_big;  // OFFSET >= VLEN
  logic          [OFF_W-1:0] offc;
  logic          [  T_W-1:0] obytes;  // offc << sew
  logic          [  T_W-1:0] q;  // whole EGs of the offset
  logic          [DB_L2-1:0] smod;  // remaining bytes of the offset
  logic          [  C_W-1:0] qc;  // q clamped to 2^(J_W+1)
  logic          [  OFF_W:0] src_x;  // highest source element read
  logic          [ XLEN-1:0] sew_mask;
  logic                      src_ok;  // some body element of a slide reads a source element
  logic signed   [  C_W-1:0] c_prime;  // source EG of the PRIME step
  logic          [      1:0] iew;
  pip_perm_ins_t             d;

  // Element index x at width w to its EG within the group.
  function automatic logic [J_W-1:0] f_eg(input logic [OFF_W:0] x, input logic [1:0] w);
    logic [T_W-1:0] b;
    b = T_W'(x) << w;
    return J_W'(b >> DB_L2);
  endfunction

  assign op = pip_perm_op_e'(i_iss.dec.op);
  assign sew = i_iss.vsew[1:0];
  assign vlmul = i_iss.vlmul;
  assign vl = OFF_W'(i_iss.vl);
  assign vstart = OFF_W'(i_iss.vstart);
  assign vl_zero = (vl == '0);

  assign is_slide = (op <= PERM_FSLIDE1DOWN);
  assign is_red = (op >= PERM_REDSUM) && (op <= PERM_FWREDOSUM);
  assign is_mword = (op == PERM_CPOP) || (op == PERM_FIRST) || (op == PERM_MSBF) ||
      (op == PERM_MSIF) || (op == PERM_MSOF);

  // vlmax = LMUL * VLEN / SEW; vlmul 5..7 are the fractional LMULs 1/8 .. 1/2.
  always_comb begin
    if (vlmul[2]) vlmax = OFF_W'((VLENB >> (4'd8 - {1'b0, vlmul})) >> sew);
    else vlmax = OFF_W'((VLENB << vlmul) >> sew);
  end

  // OFFSET of the slides (XLEN bits from rs1, or the zero-extended immediate) and the scalar
  // index of vrgather.vx/.vi.
  assign off64   = (i_iss.dec.src1 == SRC1_IMM) ? XLEN'(i_iss.dec.vs1) : i_iss.opa;
  assign off_big = |off64[XLEN-1:OFF_W-1];
  always_comb begin
    case (op)
      PERM_SLIDEUP, PERM_SLIDEDOWN: offc = off_big ? OFF_W'(VLEN) : off64[OFF_W-1:0];
      PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP, PERM_FSLIDE1DOWN: offc = OFF_W'(1);
      default: offc = '0;
    endcase
  end

  assign obytes   = T_W'(offc) << sew;
  assign q        = obytes >> DB_L2;
  assign smod     = obytes[DB_L2-1:0];
  assign qc       = (q > T_W'(2 ** (J_W + 1))) ? C_W'(2 ** (J_W + 1)) : C_W'(q);

  assign sew_mask = (sew == 2'd3) ? '1 : ((XLEN'(1) << (8 << sew)) - XLEN'(1));
  assign iew      = (op == PERM_RGATHEREI16) ? 2'd1 : sew;

  // Highest source element any body element of a slide reads.
  always_comb begin
    src_x  = '0;
    src_ok = 1'b0;
    case (op)
      PERM_SLIDEUP: begin
        src_ok = (offc < vl);
        src_x  = {1'b0, vl} - {1'b0, offc} - (OFF_W + 1)'(1);
      end
      PERM_SLIDEDOWN: begin
        src_ok = (offc < vlmax);
        src_x  = {1'b0, vl} + {1'b0, offc} - (OFF_W + 1)'(1);
        if (src_x >= {1'b0, vlmax}) src_x = {1'b0, vlmax} - (OFF_W + 1)'(1);
      end
      PERM_SLIDE1UP, PERM_FSLIDE1UP: begin
        src_ok = (vl >= OFF_W'(2));
        src_x  = {1'b0, vl} - (OFF_W + 1)'(2);
      end
      PERM_SLIDE1DOWN, PERM_FSLIDE1DOWN: begin
        src_ok = (vl >= OFF_W'(2));
        src_x  = {1'b0, vl} - (OFF_W + 1)'(1);
      end
      default: ;
    endcase
  end

  always_comb begin
    d.sb_id = i_iss.sb_id;
    d.op = op;
    if (is_slide || (op == PERM_COMPRESS)) d.path = PATH_SLIDE;
    else if ((op == PERM_RGATHER) || (op == PERM_RGATHEREI16)) d.path = PATH_GATHER;
    else if ((op >= PERM_REDSUM) && (op <= PERM_WREDSUM)) d.path = PATH_RED;
    else if (is_red) d.path = PATH_FRED;
    else d.path = PATH_MASK;
    d.sew = sew;
    d.eew_vd = is_red ? i_iss.dec.eew_vd : sew;
    d.mask_en = !i_iss.dec.vm;
    d.vma = i_iss.vma;
    d.vta = i_iss.vta;
    d.frm = i_iss.frm;
    d.vl = i_iss.vl;
    d.vstart = i_iss.vstart;
    if ((op == PERM_MV_XS) || (op == PERM_FMV_FS)) d.empty = 1'b0;
    else if (is_slide || (op == PERM_RGATHER) || (op == PERM_RGATHEREI16)) begin
      d.empty = vl_zero || (vstart >= vl);
    end else d.empty = vl_zero;
    d.vd_base = pip_word_t'(i_iss.dec.vd) * pip_word_t'(EGS_PER_REG);
    d.vs1_base = pip_word_t'(i_iss.dec.vs1) * pip_word_t'(EGS_PER_REG);
    d.vs2_base = pip_word_t'(i_iss.dec.vs2) * pip_word_t'(EGS_PER_REG);
    d.j_lo = f_eg({1'b0, vstart}, sew);
    d.j_hi = f_eg({1'b0, vl} - (OFF_W + 1)'(1), sew);
    d.j_end = is_mword ? J_W'(({1'b0, vl} - (OFF_W + 1)'(1)) >> DLEN_L2) : d.j_hi;
    d.nsrc_m1 = vlmul[2] ? '0 : J_W'((EGS_PER_REG << vlmul) - 1);
    d.vlmax = vlmax;
    d.lo_part = ((T_W'(vstart) << sew) & T_W'(DB - 1)) != '0;
    d.hi_part = ((T_W'(vl) << sew) & T_W'(DB - 1)) != '0;
    // Slides: byte rotation and source EG offset (the PERM specification, table of s and
    // delta)
    d.offc = offc;
    case (op)
      PERM_SLIDEUP: begin
        d.rot   = smod;
        d.delta = -qc;
      end
      PERM_SLIDEDOWN: begin
        d.rot   = -smod;
        d.delta = qc + ((smod != '0) ? C_W'(1) : C_W'(0));
      end
      PERM_SLIDE1UP, PERM_FSLIDE1UP: begin
        d.rot   = DB_L2'(1 << sew);
        d.delta = '0;
      end
      PERM_SLIDE1DOWN, PERM_FSLIDE1DOWN: begin
        d.rot   = -DB_L2'(1 << sew);
        d.delta = C_W'(1);
      end
      default: begin
        d.rot   = '0;
        d.delta = '0;
      end
    endcase
    d.src_ok = src_ok;
    d.src_hi = f_eg(src_x, sew);
    // The PRIME step exists only when it reads source EG j_lo + delta - 1; otherwise the held
    // EG would be zero, and the first SRC starts from zero instead (no step).
    c_prime = $signed({{(C_W - J_W) {1'b0}}, d.j_lo}) + d.delta - C_W'(1);
    d.prime = is_slide && src_ok && (c_prime >= 0) &&
        (c_prime <= $signed({{(C_W - J_W) {1'b0}}, d.src_hi}));
    d.zl = ((op == PERM_SLIDEDOWN) && (offc < vlmax)) ? (vlmax - offc) : '0;
    if ((op == PERM_FSLIDE1UP) || (op == PERM_FSLIDE1DOWN)) begin
      if (sew == 2'd3) d.xs = i_iss.opa;
      else d.xs = (&i_iss.opa[XLEN-1:32]) ? {32'h0, i_iss.opa[31:0]} : CANON_NAN32;
    end else begin
      d.xs = i_iss.opa & sew_mask;
    end
    // Gathers
    d.rho = (op == PERM_RGATHEREI16) ? (3'sd1 - $signed({1'b0, sew})) : 3'sd0;
    d.idx_hi = f_eg({1'b0, vl} - (OFF_W + 1)'(1), iew);
    d.gvx = (op == PERM_RGATHER) && (i_iss.dec.src1 != SRC1_VREG);
    d.s_valid = !off_big && (off64[OFF_W-1:0] < vlmax);
    d.s_seg = J_W'(off64[OFF_W-1:0] >> (DB_L2 - 32'(sew)));
    d.s_sel = off64[DB_L2-1:0] & DB_L2'((DB >> sew) - 1);
    d.ph0 = PH_MAIN;
  end

  // First phase: single-step instructions, the start step of slides and reductions, or the
  // first needed phase of iteration j_lo.
  always_comb begin
    o_ins = d;
    if (d.empty || (op == PERM_MV_XS) || (op == PERM_FMV_FS)) o_ins.ph0 = PH_SINGLE;
    else if (d.prime || is_red) o_ins.ph0 = PH_START;
    else o_ins.ph0 = f_first_ph(d, d.j_lo);
  end

`ifndef SYNTHESIS
  // The decoder's legality rules that the stepping relies on.
  a_vl_vlmax :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (vl <= vlmax))
  else $error("pip_perm_desc: vl above vlmax");
  a_vstart0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && (is_red || is_mword || (op == PERM_COMPRESS) || (op == PERM_IOTA)) |->
    (vstart == '0))
  else $error("pip_perm_desc: vstart not 0 for an instruction that requires it");
  a_sew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_iss.vsew[2] == 1'b0))
  else $error("pip_perm_desc: reserved SEW");
`endif

endmodule : pip_perm_desc
