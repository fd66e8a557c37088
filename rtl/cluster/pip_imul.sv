// pip_imul: partitioned integer multiplier of one lane of the shared cluster (the integer
// multiplier specification; the shared cluster specification, section "Operations").
// Function: MUL_MUL .. MUL_SMUL of pip_mul_op_e on a 64-bit lane word at SEW 8/16/32/64
//   (8, 4, 2 or 1 elements): low and high products (signed, unsigned, signed a x unsigned b),
//   multiply-add forms, widening products and multiply-adds (operands in a[31:0] and b[31:0],
//   a_ext = b_ext = 1), and vsmul with vxrm rounding and saturation. One radix-4 Booth array
//   of 32 digit rows, masked per element, plus an addend row (accumulator, vsmul rounding
//   constant, unsigned correction) and a constant row; a carry-save tree over two stages;
//   a carry-select add and the result format in the third.
// Latency: 3, fixed, fully pipelined, never stalls: i_req.valid in cycle t gives o_rsp.valid
//   in cycle t+3 with that micro-op's result; one micro-op per cycle.
//   Stage 1: operand select and widening, Booth recoding, partial products, 4 tree levels.
//   Stage 2: 4 tree levels, 16-bit segment sums for carry-in 0 and 1.
//   Stage 3: segment carries, element select, vsmul rounding and saturation.
// o_rsp.vxsat per active element (vsmul only); o_rsp.ebit and o_rsp.fflags are 0.
// Reset clears the three valid flags only. Each stage's datapath registers run on a clock gate
//   (pip_icg) enabled by the valid flag before them; i_scan_en opens the gates.
module pip_imul
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
(
    // Clock and reset; scan shift opens the stage clock gates (low when not connected)
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_scan_en = 1'b0,
    // Micro-op from the sequencer or the scalar port
    input  pip_fu_req_t i_req,
    // Result, three cycles later
    output pip_fu_rsp_t o_rsp
);

  // The datapath below is written for 64-bit lane words with eight byte-element slots.
  if (LANE_W != 64 || EL_SLOTS != 8) begin : gen_width_check
    $error("pip_imul: the multiplier needs LANE_W = 64 and EL_SLOTS = 8");
  end

  localparam int unsigned PROD_W = 128;  // product frame: element e in [2We, 2We + 2W)
  localparam int unsigned PP_ROWS = 34;  // 32 Booth digit rows, addend row, constant row
  localparam int unsigned S1_LEVELS = 4;  // tree levels in stage 1: 34 -> 23 -> 16 -> 11 -> 8
  localparam int unsigned S1_ROWS = 8;
  localparam int unsigned S2_LEVELS = 4;  // tree levels in stage 2: 8 -> 6 -> 4 -> 3 -> 2
  localparam int unsigned SEGS = 8;  // 16-bit segments of the carry-propagate add
  localparam int unsigned NDIG = 32;  // Booth digit rows
  localparam int unsigned DIG_W = 68;  // columns a digit row can set (pip_imul_booth)

  // Source of the addend row.
  typedef enum logic [1:0] {
    ADD_ZERO = 2'd0,
    ADD_C    = 2'd1,  // accumulator vd (MACC, NMSAC and their widening forms)
    ADD_A    = 2'd2,  // vs2 (MADD, NMSUB)
    ADD_RND  = 2'd3   // vsmul rounding constant 2^(SEW-2) (rnu, rne)
  } pip_imul_add_e;

  // ---------------------------------------------------------------------------------------
  // Stage 1: operation decode
  // ---------------------------------------------------------------------------------------
  pip_mul_op_e   op;
  logic          c_hi;  // result: high half of each product
  logic          c_frac;  // result: vsmul
  logic          c_x_sgn;  // multiplicand signed (high products, vsmul)
  logic          c_y_unsgn;  // multiplier unsigned (high products)
  logic          c_neg;  // product subtracted
  logic          c_swap;  // product b * c (MADD, NMSUB): multiplicand c, addend a
  logic          c_a_sgn;  // widening: a elements sign-extended
  logic          c_b_sgn;  // widening: b elements sign-extended
  pip_imul_add_e c_add;

  assign op = pip_mul_op_e'(i_req.op);

  always_comb begin
    c_hi      = 1'b0;
    c_frac    = 1'b0;
    c_x_sgn   = 1'b0;
    c_y_unsgn = 1'b0;
    c_neg     = 1'b0;
    c_swap    = 1'b0;
    c_a_sgn   = 1'b0;
    c_b_sgn   = 1'b0;
    c_add     = ADD_ZERO;
    case (op)
      MUL_MULH: begin
        c_hi    = 1'b1;
        c_x_sgn = 1'b1;
      end
      MUL_MULHU: begin
        c_hi      = 1'b1;
        c_y_unsgn = 1'b1;
      end
      MUL_MULHSU: begin
        c_hi      = 1'b1;
        c_x_sgn   = 1'b1;
        c_y_unsgn = 1'b1;
      end
      MUL_WMUL: begin
        c_a_sgn = 1'b1;
        c_b_sgn = 1'b1;
      end
      MUL_WMULSU: c_a_sgn = 1'b1;
      MUL_MACC: c_add = ADD_C;
      MUL_NMSAC: begin
        c_add = ADD_C;
        c_neg = 1'b1;
      end
      MUL_MADD: begin
        c_add  = ADD_A;
        c_swap = 1'b1;
      end
      MUL_NMSUB: begin
        c_add  = ADD_A;
        c_swap = 1'b1;
        c_neg  = 1'b1;
      end
      MUL_WMACC: begin
        c_add   = ADD_C;
        c_a_sgn = 1'b1;
        c_b_sgn = 1'b1;
      end
      MUL_WMACCU: c_add = ADD_C;
      MUL_WMACCSU: begin  // signed b x unsigned a
        c_add   = ADD_C;
        c_b_sgn = 1'b1;
      end
      MUL_WMACCUS: begin  // unsigned b x signed a
        c_add   = ADD_C;
        c_a_sgn = 1'b1;
      end
      MUL_SMUL: begin
        c_frac  = 1'b1;
        c_x_sgn = 1'b1;
        if ((i_req.vxrm == pip_isa_pkg::VXRM_RNU) || (i_req.vxrm == pip_isa_pkg::VXRM_RNE)) begin
          c_add = ADD_RND;
        end
      end
      default: ;  // MUL_MUL, MUL_WMULU: low product, no addend
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------------------
  // Widening source: elements of width 8 << (sew - 1) in v[31:0] extended to 8 << sew.
  function automatic logic [63:0] f_widen(input logic [31:0] v, input logic [1:0] sew,
                                          input logic sgn);
    logic [63:0] r;
    r = {32'd0, v};
    case (sew)
      2'd1: for (int unsigned e = 0; e < 4; e++) r[16*e+:16] = {{8{sgn & v[8*e+7]}}, v[8*e+:8]};
      2'd2:
      for (int unsigned e = 0; e < 2; e++) begin
        r[32*e+:32] = {{16{sgn & v[16*e+15]}}, v[16*e+:16]};
      end
      2'd3: r = {{32{sgn & v[31]}}, v};
      default: ;  // no widening to SEW 8
    endcase
    return r;
  endfunction

  // Per element: the element is -2^(W-1).
  function automatic logic [7:0] f_elem_min(input logic [63:0] v, input logic [1:0] sew);
    logic [7:0] r;
    r = '0;
    case (sew)
      2'd0: for (int unsigned e = 0; e < 8; e++) r[e] = (v[8*e+:8] == 8'h80);
      2'd1: for (int unsigned e = 0; e < 4; e++) r[e] = (v[16*e+:16] == 16'h8000);
      2'd2: for (int unsigned e = 0; e < 2; e++) r[e] = (v[32*e+:32] == 32'h8000_0000);
      default: r[0] = (v == 64'h8000_0000_0000_0000);
    endcase
    return r;
  endfunction

  // Per element: 2^(W-2), the rnu/rne rounding increment of a product shifted by W-1.
  function automatic logic [63:0] f_rnd_half(input logic [1:0] sew);
    case (sew)
      2'd0: return 64'h4040_4040_4040_4040;
      2'd1: return 64'h4000_4000_4000_4000;
      2'd2: return 64'h4000_0000_4000_0000;
      default: return 64'h4000_0000_0000_0000;
    endcase
  endfunction

  // Region boundaries of the product frame: the first column of every region but the first.
  function automatic logic [PROD_W-1:0] f_kill(input logic [1:0] sew);
    logic [PROD_W-1:0] k;
    k = '0;
    case (sew)
      2'd0: for (int unsigned r = 1; r < 8; r++) k[16*r] = 1'b1;
      2'd1: for (int unsigned r = 1; r < 4; r++) k[32*r] = 1'b1;
      2'd2: k[64] = 1'b1;
      default: ;
    endcase
    return k;
  endfunction

  logic [63:0] opa;  // a, widened when a_ext
  logic [63:0] opb;  // b, widened when b_ext
  logic [63:0] x;
  logic [63:0] z;
  logic [ 7:0] sat;

  assign opa = (i_req.a_ext != 2'd0) ? f_widen(i_req.a[31:0], i_req.sew, c_a_sgn) : i_req.a;
  assign opb = i_req.b_ext ? f_widen(i_req.b[31:0], i_req.sew, c_b_sgn) : i_req.b;
  assign x   = c_swap ? i_req.c : opa;

  always_comb begin
    case (c_add)
      ADD_C:   z = i_req.c;
      ADD_A:   z = i_req.a;
      ADD_RND: z = f_rnd_half(i_req.sew);
      default: z = '0;
    endcase
  end

  // vsmul saturates only for (-2^(W-1)) x (-2^(W-1)).
  assign sat = c_frac ? (f_elem_min(i_req.a, i_req.sew) & f_elem_min(i_req.b, i_req.sew)) : '0;

  // ---------------------------------------------------------------------------------------
  // Stage 1: partial products and the first tree levels
  // ---------------------------------------------------------------------------------------
  // Columns a row can set. Digit row i covers DIG_W columns from column 2i - 2 (pip_imul_booth);
  // the addend and constant rows cover the frame. Through the tree, a sum row can set the
  // columns of its three rows, a carry row the columns where two of them meet, one up.
  function automatic int unsigned f_dig_off(input int unsigned i);
    return (i == 0) ? 0 : 2 * i - 2;
  endfunction

  function automatic logic [PP_ROWS-1:0][PROD_W-1:0] f_pp_live();
    logic [PP_ROWS-1:0][PROD_W-1:0] m;
    for (int unsigned i = 0; i < NDIG; i++) begin
      m[i] = ((PROD_W'(1) << DIG_W) - 1) << f_dig_off(i);
    end
    m[NDIG]   = '1;
    m[NDIG+1] = '1;
    return m;
  endfunction

  function automatic logic [S1_ROWS-1:0][PROD_W-1:0] f_s1_live();
    logic        [PP_ROWS-1:0][PROD_W-1:0] m;
    logic        [PP_ROWS-1:0][PROD_W-1:0] n;
    logic        [S1_ROWS-1:0][PROD_W-1:0] r;
    int unsigned                           rows;
    int unsigned                           grp;
    m    = f_pp_live();
    rows = PP_ROWS;
    for (int unsigned l = 0; l < S1_LEVELS; l++) begin
      n   = '0;
      grp = rows / 3;
      for (int unsigned g = 0; g < grp; g++) begin
        n[2*g]   = m[3*g] | m[3*g+1] | m[3*g+2];
        n[2*g+1] = ((m[3*g] & m[3*g+1]) | (m[3*g] & m[3*g+2]) | (m[3*g+1] & m[3*g+2])) << 1;
      end
      for (int unsigned p = 3 * grp; p < rows; p++) n[p-grp] = m[p];
      m    = n;
      rows = 2 * grp + (rows % 3);
    end
    for (int unsigned k = 0; k < S1_ROWS; k++) r[k] = m[k];
    return r;
  endfunction

  localparam logic [PP_ROWS-1:0][PROD_W-1:0] PP_LIVE = f_pp_live();
  localparam logic [S1_ROWS-1:0][PROD_W-1:0] S1_LIVE = f_s1_live();

  logic [   NDIG-1:0][ DIG_W-1:0] pp_dig;
  logic [        1:0][PROD_W-1:0] pp_zk;  // addend row, constant row
  logic [PP_ROWS-1:0][PROD_W-1:0] pp_rows;
  logic [S1_ROWS-1:0][PROD_W-1:0] t1_rows;

  pip_imul_booth #(
      .ROWS (PP_ROWS),
      .DIG_W(DIG_W)
  ) u_booth (
      .i_x      (x),
      .i_y      (opb),
      .i_z      (z),
      .i_sew    (i_req.sew),
      .i_x_sgn  (c_x_sgn),
      .i_y_unsgn(c_y_unsgn),
      .i_neg    (c_neg),
      .o_dig    (pp_dig),
      .o_rows   (pp_zk)
  );

  for (genvar i = 0; i < NDIG; i++) begin : gen_pp
    assign pp_rows[i] = PROD_W'(pp_dig[i]) << f_dig_off(i);
  end
  assign pp_rows[NDIG]   = pp_zk[0];
  assign pp_rows[NDIG+1] = pp_zk[1];

  pip_imul_tree #(
      .ROWS_IN (PP_ROWS),
      .LEVELS  (S1_LEVELS),
      .ROWS_OUT(S1_ROWS),
      .WIDTH   (PROD_W),
      .LIVE    (PP_LIVE)
  ) u_tree1 (
      .i_rows(pp_rows),
      .i_kill(f_kill(i_req.sew)),
      .o_rows(t1_rows)
  );

  // ---------------------------------------------------------------------------------------
  // Stage clocks: the datapath registers of a stage load on a gated copy of i_clk whose enable
  // is the valid flag of the stage before (a clock gate per register bank instead of a
  // multiplexer per register bit); the valid flags stay on i_clk.
  // ---------------------------------------------------------------------------------------
  logic s1_valid_r;
  logic s2_valid_r;
  logic s1_clk;
  logic s2_clk;
  logic rsp_clk;

  pip_icg u_icg_s1 (
      .i_clk    (i_clk),
      .i_en     (i_req.valid),
      .i_test_en(i_scan_en),
      .o_clk    (s1_clk)
  );

  pip_icg u_icg_s2 (
      .i_clk    (i_clk),
      .i_en     (s1_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (s2_clk)
  );

  pip_icg u_icg_rsp (
      .i_clk    (i_clk),
      .i_en     (s2_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (rsp_clk)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------------------
  logic [        1:0]             s1_sew_r;
  logic                           s1_hi_r;
  logic                           s1_frac_r;
  logic [        1:0]             s1_vxrm_r;
  logic [        7:0]             s1_sat_r;
  logic [        7:0]             s1_eact_r;
  logic [S1_ROWS-1:0][PROD_W-1:0] s1_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_req.valid;
    end
  end

  always_ff @(posedge s1_clk) begin
    s1_sew_r  <= i_req.sew;
    s1_hi_r   <= c_hi;
    s1_frac_r <= c_frac;
    s1_vxrm_r <= i_req.vxrm;
    s1_sat_r  <= sat;
    s1_eact_r <= i_req.eact;
    s1_rows_r <= t1_rows & S1_LIVE;  // columns that are always zero have no register
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: last tree levels and segment sums
  // ---------------------------------------------------------------------------------------
  logic [1:0][PROD_W-1:0] t2_rows;
  logic [SEGS-1:0][15:0] seg_sum0;
  logic [SEGS-1:0][15:0] seg_sum1;
  logic [SEGS-1:0] seg_cout0;
  logic [SEGS-1:0] seg_cout1;

  pip_imul_tree #(
      .ROWS_IN (S1_ROWS),
      .LEVELS  (S2_LEVELS),
      .ROWS_OUT(2),
      .WIDTH   (PROD_W),
      .LIVE    (S1_LIVE)
  ) u_tree2 (
      .i_rows(s1_rows_r),
      .i_kill(f_kill(s1_sew_r)),
      .o_rows(t2_rows)
  );

  pip_imul_segadd u_segadd (
      .i_s    (t2_rows[0]),
      .i_c    (t2_rows[1]),
      .o_sum0 (seg_sum0),
      .o_cout0(seg_cout0),
      .o_sum1 (seg_sum1),
      .o_cout1(seg_cout1)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 2 registers
  // ---------------------------------------------------------------------------------------
  logic [     1:0]       s2_sew_r;
  logic                  s2_hi_r;
  logic                  s2_frac_r;
  logic [     1:0]       s2_vxrm_r;
  logic [     7:0]       s2_sat_r;
  logic [     7:0]       s2_eact_r;
  logic [SEGS-1:0][15:0] s2_sum0_r;
  logic [SEGS-1:0][15:0] s2_sum1_r;
  logic [SEGS-1:0]       s2_cout0_r;
  logic [SEGS-1:0]       s2_cout1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge s2_clk) begin
    s2_sew_r   <= s1_sew_r;
    s2_hi_r    <= s1_hi_r;
    s2_frac_r  <= s1_frac_r;
    s2_vxrm_r  <= s1_vxrm_r;
    s2_sat_r   <= s1_sat_r;
    s2_eact_r  <= s1_eact_r;
    s2_sum0_r  <= seg_sum0;
    s2_sum1_r  <= seg_sum1;
    s2_cout0_r <= seg_cout0;
    s2_cout1_r <= seg_cout1;
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: segment carries and result format
  // ---------------------------------------------------------------------------------------
  logic [63:0] res_data;
  logic [ 7:0] res_vxsat;

  pip_imul_fmt u_fmt (
      .i_sum0 (s2_sum0_r),
      .i_cout0(s2_cout0_r),
      .i_sum1 (s2_sum1_r),
      .i_cout1(s2_cout1_r),
      .i_sew  (s2_sew_r),
      .i_hi   (s2_hi_r),
      .i_frac (s2_frac_r),
      .i_vxrm (s2_vxrm_r),
      .i_sat  (s2_sat_r),
      .o_data (res_data)
  );

  assign res_vxsat = s2_sat_r & s2_eact_r & f_slots(s2_sew_r);

  // ---------------------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------------------
  logic        rsp_valid_r;
  logic [63:0] rsp_data_r;
  logic [ 7:0] rsp_vxsat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge rsp_clk) begin
    rsp_data_r  <= res_data;
    rsp_vxsat_r <= res_vxsat;
  end

  always_comb begin
    o_rsp        = '0;
    o_rsp.valid  = rsp_valid_r;
    o_rsp.data   = rsp_data_r;
    o_rsp.vxsat  = rsp_vxsat_r;
    o_rsp.ebit   = '0;
    o_rsp.fflags = '0;
  end

  // Request fields for other functional units.
  logic unused_req;
  assign unused_req = ^{i_req.ebit, i_req.ebase, i_req.frm};

`ifndef SYNTHESIS
  logic req_widen;
  assign req_widen = (op == MUL_WMUL) || (op == MUL_WMULU) || (op == MUL_WMULSU) ||
                     (op == MUL_WMACC) || (op == MUL_WMACCU) || (op == MUL_WMACCSU) ||
                     (op == MUL_WMACCUS);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(i_req.valid))
  else $error("pip_imul: request valid unknown");
  a_op_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> (i_req.op <= 7'(MUL_SMUL)))
  else $error("pip_imul: operation code is not a multiply");
  a_shape_widen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid && req_widen |-> (i_req.a_ext == 2'd1) && i_req.b_ext && (i_req.sew != 2'd0))
  else $error("pip_imul: widening multiply without a_ext = b_ext = 1 or at SEW 8");
  a_shape_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid && !req_widen |-> (i_req.a_ext == 2'd0) && !i_req.b_ext)
  else $error("pip_imul: a_ext or b_ext set for a single-width multiply");
  a_eact_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> ((i_req.eact & ~f_slots(
      i_req.sew
  )) == '0))
  else $error("pip_imul: active element in a slot past the last element");
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> ##3 o_rsp.valid)
  else $error("pip_imul: no response three cycles after a request");
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) o_rsp.valid |-> $past(
      i_req.valid, 3
  ))
  else $error("pip_imul: response without a request three cycles earlier");
  a_rows_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_req.valid |-> ((t1_rows & ~S1_LIVE) == '0))
  else $error("pip_imul: a stage-1 row sets a column that has no register");
  a_vxsat_frac :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    s2_valid_r |-> (s2_frac_r || (s2_sat_r == '0)) && !(s2_frac_r && s2_hi_r))
  else $error("pip_imul: saturation or two result kinds outside vsmul");
`endif

endmodule
