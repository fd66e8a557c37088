// pip_valu_lane: VALU datapath of one 64-bit lane behind the ARITH0 sequencer (the VALU lane
// specification).
// Function: every pip_valu_op_e operation on a lane word at SEW 8/16/32/64: partitioned add,
//   subtract, carry/borrow, logic, shifts, compares (one bit per element), min/max, merge and
//   moves, widening/narrowing, extension, element index, saturating, averaging, scaling-shift
//   and clip operations with vxrm rounding, mask-register logic. Per-element vxsat restricted
//   to active elements.
// Latency: 2, fixed, fully pipelined, no stall: i_req.valid in cycle t gives o_rsp.valid in
//   cycle t+2. Stage 1: operand extension, partitioned adder, shifter, logic, merge, index.
//   Stage 2: compare bits, min/max select, saturation, rounding increment, clip and pack.
// Reset clears the two valid flags only.
module pip_valu_lane
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
(
    // Clock and reset
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Micro-op from the sequencer
    input  pip_fu_req_t i_req,
    // Result to the sequencer
    output pip_fu_rsp_t o_rsp
);

  // The datapath below is written for 64-bit lane words with eight byte-element slots.
  if (LANE_W != 64 || EL_SLOTS != 8) begin : gen_width_check
    $error("pip_valu_lane: the lane datapath needs LANE_W = 64 and EL_SLOTS = 8");
  end

  typedef enum logic [2:0] {
    R1_SUM   = 3'd0,  // adder sum
    R1_SHIFT = 3'd1,  // shifter
    R1_LOGIC = 3'd2,  // bitwise and mask-register logic
    R1_MERGE = 3'd3,  // ebit ? B : A
    R1_A     = 3'd4,  // operand A (extension, whole-register move)
    R1_B     = 3'd5,  // operand B (vmv.s.x)
    R1_ID    = 3'd6   // element index
  } pip_valu_r1_e;

  // ---------------------------------------------------------------------------------------
  // Stage 1: operation decode
  // ---------------------------------------------------------------------------------------
  pip_valu_op_e op;
  logic         c_sgn_ext;  // extension of narrow operands is signed
  logic         c_sub;  // Y = ~B
  logic         c_swap;  // X = B, Y from A (vrsub)
  logic         c_cin_v0;  // carry-in = ebit
  logic         c_cin_nv0;  // carry-in = !ebit (borrow-in)
  logic         c_signed;  // signed compare / extension bit
  logic         c_left;
  logic         c_arith;
  pip_valu_r1_e c_r1;

  assign op = pip_valu_op_e'(i_req.op);

  always_comb begin
    c_sgn_ext = 1'b0;
    c_sub     = 1'b0;
    c_swap    = 1'b0;
    c_cin_v0  = 1'b0;
    c_cin_nv0 = 1'b0;
    c_signed  = 1'b0;
    c_left    = 1'b0;
    c_arith   = 1'b0;
    c_r1      = R1_SUM;
    case (op)
      VALU_ADD, VALU_WADDU, VALU_SADDU, VALU_AADDU: ;
      VALU_WADD: c_sgn_ext = 1'b1;
      VALU_SADD, VALU_AADD: c_signed = 1'b1;
      VALU_SUB, VALU_WSUBU, VALU_SSUBU, VALU_ASUBU, VALU_MSEQ, VALU_MSNE, VALU_MSLTU,
      VALU_MSLEU, VALU_MSGTU, VALU_MINU, VALU_MAXU:
      c_sub = 1'b1;
      VALU_WSUB: begin
        c_sub     = 1'b1;
        c_sgn_ext = 1'b1;
      end
      VALU_SSUB, VALU_ASUB, VALU_MSLT, VALU_MSLE, VALU_MSGT, VALU_MIN, VALU_MAX: begin
        c_sub    = 1'b1;
        c_signed = 1'b1;
      end
      VALU_RSUB: begin
        c_sub  = 1'b1;
        c_swap = 1'b1;
      end
      VALU_ADC, VALU_MADC: c_cin_v0 = 1'b1;
      VALU_SBC, VALU_MSBC: begin
        c_sub     = 1'b1;
        c_cin_nv0 = 1'b1;
      end
      VALU_AND, VALU_OR, VALU_XOR, VALU_MAND, VALU_MNAND, VALU_MANDN, VALU_MXOR, VALU_MOR,
      VALU_MNOR, VALU_MORN, VALU_MXNOR:
      c_r1 = R1_LOGIC;
      VALU_SLL: begin
        c_r1   = R1_SHIFT;
        c_left = 1'b1;
      end
      VALU_SRL, VALU_SSRL, VALU_NSRL, VALU_NCLIPU: c_r1 = R1_SHIFT;
      VALU_SRA, VALU_SSRA, VALU_NSRA, VALU_NCLIP: begin
        c_r1    = R1_SHIFT;
        c_arith = 1'b1;
      end
      VALU_MERGE: c_r1 = R1_MERGE;
      VALU_ZEXT, VALU_MV_NR: c_r1 = R1_A;
      VALU_SEXT: begin
        c_r1      = R1_A;
        c_sgn_ext = 1'b1;
      end
      VALU_MV_SX: c_r1 = R1_B;
      VALU_ID: c_r1 = R1_ID;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: operands, adder, shifter, logic
  // ---------------------------------------------------------------------------------------
  logic [63:0] a_ext;
  logic [63:0] b_ext;
  logic [63:0] opa;
  logic [63:0] opb;
  logic [63:0] x;
  logic [63:0] y;
  logic [7:0] start;
  logic [7:0] cin_e;
  logic [63:0] sum;
  logic [7:0] cout_b;
  logic [7:0] cout_e;
  logic [7:0] x_msb;
  logic [7:0] y_msb;
  logic [7:0] s_msb;
  logic [7:0] ext_e;
  logic [7:0] ovf_e;
  logic [7:0] beq;
  logic [7:0] eq_e;
  logic [63:0] sh_res;
  logic [7:0] sh_guard;
  logic [7:0] sh_sticky;
  logic [63:0] logic_res;
  logic [63:0] merge_res;
  logic [3:0][63:0] id_s;
  logic [63:0] r1;

  pip_valu_ext u_ext_a (
      .i_d  (i_req.a),
      .i_sew(i_req.sew),
      .i_r  (i_req.a_ext),
      .i_sgn(c_sgn_ext),
      .o_d  (a_ext)
  );

  pip_valu_ext u_ext_b (
      .i_d  (i_req.b),
      .i_sew(i_req.sew),
      .i_r  ({1'b0, i_req.b_ext}),
      .i_sgn(c_sgn_ext),
      .o_d  (b_ext)
  );

  assign opa   = a_ext;
  assign opb   = b_ext;
  assign x     = c_swap ? opb : opa;
  assign y     = c_sub ? ~(c_swap ? opa : opb) : opb;
  assign start = f_byte_start(i_req.sew);

  always_comb begin
    if (c_cin_v0) begin
      cin_e = i_req.ebit;
    end else if (c_cin_nv0) begin
      cin_e = ~i_req.ebit;
    end else begin
      cin_e = {8{c_sub}};
    end
  end

  pip_valu_padd u_add (
      .i_x    (x),
      .i_y    (y),
      .i_start(start),
      .i_cin  (f_elem_to_byte(cin_e, i_req.sew)),
      .o_sum  (sum),
      .o_cout (cout_b)
  );

  // Element flags: carry-out, (W+1)-th bit of the sum (signed or unsigned extension), signed
  // overflow, equality.
  assign cout_e = f_byte_top(cout_b, i_req.sew);
  assign x_msb  = f_elem_msb(x, i_req.sew);
  assign y_msb  = f_elem_msb(y, i_req.sew);
  assign s_msb  = f_elem_msb(sum, i_req.sew);
  assign ext_e  = (x_msb & {8{c_signed}}) ^ (c_signed ? y_msb : {8{c_sub}}) ^ cout_e;
  assign ovf_e  = ~(x_msb ^ y_msb) & (s_msb ^ x_msb);

  for (genvar i = 0; i < 8; i++) begin : gen_beq
    assign beq[i] = (opa[8*i+:8] == opb[8*i+:8]);
  end
  assign eq_e = f_byte_all(beq, i_req.sew);

  pip_valu_shift u_shift (
      .i_a     (opa),
      .i_sh    (opb),
      .i_sew   (i_req.sew),
      .i_left  (c_left),
      .i_arith (c_arith),
      .o_res   (sh_res),
      .o_guard (sh_guard),
      .o_sticky(sh_sticky)
  );

  always_comb begin
    case (op)
      VALU_AND, VALU_MAND: logic_res = opa & opb;
      VALU_OR, VALU_MOR: logic_res = opa | opb;
      VALU_XOR, VALU_MXOR: logic_res = opa ^ opb;
      VALU_MNAND: logic_res = ~(opa & opb);
      VALU_MANDN: logic_res = opa & ~opb;
      VALU_MNOR: logic_res = ~(opa | opb);
      VALU_MORN: logic_res = opa | ~opb;
      default: logic_res = ~(opa ^ opb);
    endcase
  end

  assign merge_res = (f_elem_to_bit(
      i_req.ebit, i_req.sew
  ) & opb) | (~f_elem_to_bit(
      i_req.ebit, i_req.sew
  ) & opa);

  // Element index: ebase is a multiple of the lane's element count, so index = ebase | e.
  for (genvar s = 0; s < 4; s++) begin : gen_id
    localparam int unsigned W = 8 << s;
    for (genvar e = 0; e < (8 >> s); e++) begin : gen_e
      assign id_s[s][e*W+:W] = W'(i_req.ebase | pip_vl_t'(e));
    end
  end

  always_comb begin
    case (c_r1)
      R1_SHIFT: r1 = sh_res;
      R1_LOGIC: r1 = logic_res;
      R1_MERGE: r1 = merge_res;
      R1_A: r1 = opa;
      R1_B: r1 = opb;
      R1_ID: r1 = id_s[i_req.sew];
      default: r1 = sum;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------------------
  logic                s1_valid_r;
  pip_valu_op_e        s1_op_r;
  logic         [ 1:0] s1_sew_r;
  logic         [ 1:0] s1_vxrm_r;
  logic         [ 7:0] s1_eact_r;
  logic         [63:0] s1_res_r;
  logic         [63:0] s1_a_r;
  logic         [63:0] s1_b_r;
  logic         [ 7:0] s1_cout_r;
  logic         [ 7:0] s1_ext_r;
  logic         [ 7:0] s1_eq_r;
  logic         [ 7:0] s1_ovf_r;
  logic         [ 7:0] s1_xmsb_r;
  logic         [ 7:0] s1_guard_r;
  logic         [ 7:0] s1_sticky_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req.valid) begin
      s1_op_r     <= op;
      s1_sew_r    <= i_req.sew;
      s1_vxrm_r   <= i_req.vxrm;
      s1_eact_r   <= i_req.eact;
      s1_res_r    <= r1;
      s1_a_r      <= opa;
      s1_b_r      <= opb;
      s1_cout_r   <= cout_e;
      s1_ext_r    <= ext_e;
      s1_eq_r     <= eq_e;
      s1_ovf_r    <= ovf_e;
      s1_xmsb_r   <= x_msb;
      s1_guard_r  <= sh_guard;
      s1_sticky_r <= sh_sticky;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: compare bits, min/max, saturation
  // ---------------------------------------------------------------------------------------
  logic [63:0] msbm;  // most significant bit of every element
  logic [ 7:0] lt;
  logic [ 7:0] le;
  logic [ 7:0] cmp;
  logic [63:0] minmax;
  logic [ 7:0] take_a;
  logic [ 7:0] sat_e;
  logic [63:0] sat_val;
  logic [63:0] sat_res;

  assign msbm = f_msb_mask(s1_sew_r);
  assign lt   = s1_ext_r;
  assign le   = s1_ext_r | s1_eq_r;

  always_comb begin
    case (s1_op_r)
      VALU_MSEQ: cmp = s1_eq_r;
      VALU_MSNE: cmp = ~s1_eq_r;
      VALU_MSLTU, VALU_MSLT: cmp = lt;
      VALU_MSLEU, VALU_MSLE: cmp = le;
      VALU_MSGTU, VALU_MSGT: cmp = ~le;
      VALU_MADC: cmp = s1_cout_r;
      VALU_MSBC: cmp = ~s1_cout_r;
      default: cmp = '0;
    endcase
  end

  assign take_a = ((s1_op_r == VALU_MINU) || (s1_op_r == VALU_MIN)) ? lt : ~lt;
  assign minmax = (f_elem_to_bit(
      take_a, s1_sew_r
  ) & s1_a_r) | (~f_elem_to_bit(
      take_a, s1_sew_r
  ) & s1_b_r);

  always_comb begin
    case (s1_op_r)
      VALU_SADDU: begin
        sat_e   = s1_cout_r;
        sat_val = '1;
      end
      VALU_SSUBU: begin
        sat_e   = ~s1_cout_r;
        sat_val = '0;
      end
      VALU_SADD, VALU_SSUB: begin
        // Positive overflow to the maximum, negative to the minimum (sign of A).
        sat_e = s1_ovf_r;
        sat_val = (f_elem_to_bit(s1_xmsb_r, s1_sew_r) & msbm) |
            (~f_elem_to_bit(s1_xmsb_r, s1_sew_r) & ~msbm);
      end
      default: begin
        sat_e   = '0;
        sat_val = '0;
      end
    endcase
  end
  assign sat_res = (f_elem_to_bit(
      sat_e, s1_sew_r
  ) & sat_val) | (~f_elem_to_bit(
      sat_e, s1_sew_r
  ) & s1_res_r);

  // ---------------------------------------------------------------------------------------
  // Stage 2: rounding increment (averaging and scaling shifts, clips), narrowing
  // ---------------------------------------------------------------------------------------
  logic        avg;
  logic [63:0] inc_in;
  logic [ 7:0] rl;  // LSB of the shifted value
  logic [ 7:0] rg;  // guard bit
  logic [ 7:0] rs;  // sticky bit
  logic [ 7:0] rinc;
  logic [63:0] rounded;
  logic [ 7:0] rnd_cout;
  logic        clip_op;
  logic [31:0] nar_pack;
  logic [ 7:0] nar_sat;

  assign avg = (s1_op_r == VALU_AADDU) || (s1_op_r == VALU_AADD) ||
               (s1_op_r == VALU_ASUBU) || (s1_op_r == VALU_ASUB);

  // Averaging: the (W+1)-bit sum shifted right by one, its top bit the extension bit.
  always_comb begin
    if (avg) begin
      inc_in = ((s1_res_r >> 1) & ~msbm) | (f_elem_to_bit(s1_ext_r, s1_sew_r) & msbm);
      rl     = f_elem_bit(s1_res_r, s1_sew_r, 1'b1);
      rg     = f_elem_bit(s1_res_r, s1_sew_r, 1'b0);
      rs     = '0;
    end else begin
      inc_in = s1_res_r;
      rl     = f_elem_bit(s1_res_r, s1_sew_r, 1'b0);
      rg     = s1_guard_r;
      rs     = s1_sticky_r;
    end
  end

  // Rounding increment (RISC-V "V" Vector Extension 1.0, section 3.8).
  always_comb begin
    case (s1_vxrm_r)
      pip_isa_pkg::VXRM_RNU: rinc = rg;
      pip_isa_pkg::VXRM_RNE: rinc = rg & (rs | rl);
      pip_isa_pkg::VXRM_RDN: rinc = '0;
      default: rinc = ~rl & (rg | rs);  // VXRM_ROD
    endcase
  end

  pip_valu_padd u_round (
      .i_x    (inc_in),
      .i_y    ('0),
      .i_start(f_byte_start(s1_sew_r)),
      .i_cin  (f_elem_to_byte(rinc, s1_sew_r)),
      .o_sum  (rounded),
      .o_cout (rnd_cout)
  );

  assign clip_op = (s1_op_r == VALU_NCLIPU) || (s1_op_r == VALU_NCLIP);

  pip_valu_fix u_fix (
      .i_v   (clip_op ? rounded : s1_res_r),
      .i_sew (s1_sew_r),
      .i_clip(clip_op),
      .i_sgn (s1_op_r == VALU_NCLIP),
      .o_pack(nar_pack),
      .o_sat (nar_sat)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 2: result select and output registers
  // ---------------------------------------------------------------------------------------
  logic        [63:0] r2;
  logic        [ 7:0] vxsat;
  logic               rsp_valid_r;
  pip_fu_rsp_t        rsp_r;

  always_comb begin
    case (s1_op_r)
      VALU_MSEQ, VALU_MSNE, VALU_MSLTU, VALU_MSLT, VALU_MSLEU, VALU_MSLE, VALU_MSGTU,
      VALU_MSGT, VALU_MADC, VALU_MSBC:
      r2 = '0;
      VALU_MINU, VALU_MIN, VALU_MAXU, VALU_MAX: r2 = minmax;
      VALU_SADDU, VALU_SADD, VALU_SSUBU, VALU_SSUB: r2 = sat_res;
      VALU_AADDU, VALU_AADD, VALU_ASUBU, VALU_ASUB, VALU_SSRL, VALU_SSRA: r2 = rounded;
      VALU_NSRL, VALU_NSRA, VALU_NCLIPU, VALU_NCLIP: r2 = {32'd0, nar_pack};
      default: r2 = s1_res_r;
    endcase
  end

  assign vxsat = (clip_op ? nar_sat : sat_e) & s1_eact_r & f_slots(s1_sew_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      rsp_r.valid  <= 1'b1;
      rsp_r.data   <= r2;
      rsp_r.ebit   <= cmp & f_slots(s1_sew_r);
      rsp_r.vxsat  <= vxsat;
      rsp_r.fflags <= '0;
    end
  end

  always_comb begin
    o_rsp       = rsp_r;
    o_rsp.valid = rsp_valid_r;
  end

  // Request fields for other functional units, and carry-outs of the rounding incrementer
  // (never set: a shifted or averaged value plus one fits in its element).
  logic unused_req;
  assign unused_req = ^{i_req.c, i_req.frm, rnd_cout, rsp_r.valid};

  // Element width of the response, for the assertion below.
  logic [1:0] s1_sew_r_d;
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s1_sew_r_d <= s1_sew_r;
    end
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_req.valid))
  else $error("pip_valu_lane: request valid unknown");
  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req.valid |-> (i_req.op <= 7'(VALU_MV_NR)))
  else $error("pip_valu_lane: operation code out of range");
  a_slots_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp.valid |-> (((o_rsp.ebit | o_rsp.vxsat) & ~f_slots(
      s1_sew_r_d
  )) == '0))
  else $error("pip_valu_lane: per-element output set in a slot past the last element");
`endif

endmodule
