// pip_div_rec: radix-4 restoring digit recurrence of the divide / square-root unit, shared
// by integer divide, FP divide and FP square root.
// Load (one clock edge): integer: the dividend is split into the initial partial remainder
//   and the bits still to bring down, |x| >> 2d and |x| << (64 - 2d) for d digits; 3 * divisor.
//   FP divide: remainder = significand(x) >> 1, divisor = significand(y), 13 (FP32) or 28
//   (FP64) digits. FP square root: the radicand's significand aligned to an even exponent,
//   13 or 27 digits. Special results and integer results without a digit load 0 digits.
// Iteration (one digit per cycle, one adder delay): divide: X = 4R + next 2 bits, digit
//   q = max k in 0..3 with X - k*D >= 0; square root: X = 16R + next 4 bits, digit
//   q = max k with X - k*(8Q + k) >= 0 (Q the root so far). The three candidates are
//   computed in parallel (X - D or X - (8Q+1); X - 2D or X - (16Q+4); X - 3D or
//   X - 16Q - 8Q - 9 through a carry-save stage); R becomes the chosen one, Q = 4Q + q.
// Handshakes: i_opd_valid/o_opd_ready (ready while empty or in the cycle the element
//   leaves). o_fin_valid: the element's last digit is done; it leaves at the end of this
//   cycle (the rounding stages never stall). o_admit_ok: at most ADMIT_DIGITS digits left.
// Latency: d digits take d + 1 cycles from the load to o_fin_valid.
// Reset clears the valid flag and the digit counter; the datapath registers load on clock
//   gates (pip_icg, opened by i_scan_en) enabled by their load or step condition.
module pip_div_rec
  import pip_pkg::*;
  import pip_div_pkg::*;
(
    // Clock and reset
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_scan_en,
    // Prepared operands
    input  logic                    i_opd_valid,
    input  pip_div_opd_t            i_opd,
    output logic                    o_opd_ready,
    // Admission hint to the sequencer
    output logic                    o_admit_ok,
    // Finished element to the rounding stages
    output logic                    o_fin_valid,
    output pip_div_fin_t            o_fin,
    output logic         [DV_W-1:0] o_quo,        // quotient or root
    output logic         [DV_W-1:0] o_rem         // final partial remainder
);

  localparam int unsigned REC_W = DV_W + 3;  // candidate 4R + 3 - k*D < 2^66, with a sign bit
  localparam int unsigned DIG_INT_MAX = DV_W / 2;
  // Radix-4 digits per FP element. FP32 divide: quotient of 25 or 26 bits (24 significand
  // bits, a round bit, a sticky bit); FP64 divide: 55 or 56 bits. Square root: 26 (FP32) and
  // 54 (FP64) root bits, the significand and at least one round bit.
  localparam logic [DCNT_W-1:0] DIG_FDIV_S = DCNT_W'(13);
  localparam logic [DCNT_W-1:0] DIG_FDIV_D = DCNT_W'(28);
  localparam logic [DCNT_W-1:0] DIG_FSQRT_S = DCNT_W'(13);
  localparam logic [DCNT_W-1:0] DIG_FSQRT_D = DCNT_W'(27);
  // Cycles from admission to the load: the two unpack stages. The next element is admitted
  // when this many digits are left, so that it arrives as the recurrence frees.
  localparam logic [DCNT_W-1:0] ADMIT_DIGITS = DCNT_W'(2);

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic                      valid_r;
  logic                      valid_nxt;
  logic         [DCNT_W-1:0] cnt_r;  // digits left
  logic         [DCNT_W-1:0] cnt_nxt;
  logic                      sqrt_r;  // square-root recurrence
  pip_div_fin_t              fin_r;
  logic         [  DV_W-1:0] rem_r;  // partial remainder
  logic         [  DV_W-1:0] low_r;  // dividend / radicand bits still to bring down, left-aligned
  logic         [  DV_W-1:0] quo_r;  // quotient / root digits so far
  logic         [  DV_W-1:0] dv_r;  // divisor
  logic         [  DV_W+1:0] dv3_r;  // 3 * divisor

  logic                      load;
  logic                      step;  // one digit this cycle
  logic                      done;

  assign done        = valid_r && (cnt_r == '0);
  assign step        = valid_r && (cnt_r != '0);
  assign o_opd_ready = !valid_r || done;
  assign load        = i_opd_valid && o_opd_ready;

  // ---------------------------------------------------------------------------------------
  // Load values
  // ---------------------------------------------------------------------------------------
  logic                      ld_fp64;
  logic                      ld_sqrt;
  logic         [2*DV_W-1:0] ld_split;  // {initial remainder, bits to bring down}
  logic         [  DV_W-1:0] ld_rem;
  logic         [  DV_W-1:0] ld_low;
  logic         [  DV_W-1:0] ld_dv;
  logic         [  DV_W+1:0] ld_dv3;
  logic         [DCNT_W-1:0] ld_cnt;
  logic         [ EXP_W-1:0] ld_ebase;
  logic         [ DV_W-12:0] sx;  // FP significands with the hidden bit at bit 52
  logic         [ DV_W-12:0] sy;
  pip_div_fin_t              ld_fin;

  assign ld_fp64  = i_opd.ctx.sew == 2'd3;
  assign ld_sqrt  = i_opd.ctx.kind == DK_FSQRT;
  assign sx       = i_opd.x[DV_W-1:11];
  assign sy       = i_opd.y[DV_W-1:11];
  // Integer dividend: {0, |x|} << (64 - 2d) puts |x| >> 2d in the upper word.
  assign ld_split = {{DV_W{1'b0}}, i_opd.x} << {i_opd.align, 1'b0};

  always_comb begin
    case (i_opd.ctx.kind)
      DK_FDIV: begin
        ld_rem = {12'b0, sx[DV_W-12:1]};
        ld_low = {sx[0], {(DV_W - 1) {1'b0}}};
        ld_dv  = {11'b0, sy};
        ld_cnt = ld_fp64 ? DIG_FDIV_D : DIG_FDIV_S;
      end
      DK_FSQRT: begin
        // An odd exponent keeps the significand at the top: the radicand's leading digit
        // pair then holds the hidden bit and the first fraction bit.
        ld_rem = '0;
        ld_low = i_opd.ex[0] ? i_opd.x : {1'b0, i_opd.x[DV_W-1:1]};
        ld_dv  = '0;
        ld_cnt = ld_fp64 ? DIG_FSQRT_D : DIG_FSQRT_S;
      end
      default: begin
        ld_rem = ld_split[2*DV_W-1:DV_W];
        ld_low = ld_split[DV_W-1:0];
        ld_dv  = i_opd.y;
        ld_cnt = i_opd.digits;
      end
    endcase
    if (i_opd.sp != SP_NONE) begin
      ld_cnt = '0;
    end
  end

  assign ld_dv3 = {2'b0, ld_dv} + {1'b0, ld_dv, 1'b0};

  // Biased exponent of quotient bit 2d - 1 (divide) or of the root's leading bit.
  always_comb begin
    if (ld_sqrt) begin
      ld_ebase = {i_opd.ex[EXP_W-1], i_opd.ex[EXP_W-1:1]} + f_bias(ld_fp64);
    end else begin
      ld_ebase = i_opd.ex - i_opd.ey + f_bias(ld_fp64);
    end
  end

  always_comb begin
    ld_fin        = '0;
    ld_fin.ctx    = i_opd.ctx;
    ld_fin.neg_q  = i_opd.neg_q;
    ld_fin.neg_r  = i_opd.neg_r;
    ld_fin.y_zero = i_opd.y_zero;
    ld_fin.sign   = i_opd.sign;
    ld_fin.ebase  = ld_ebase;
    ld_fin.sp     = i_opd.sp;
    ld_fin.sp_nv  = i_opd.sp_nv;
    ld_fin.sp_dz  = i_opd.sp_dz;
  end

  // ---------------------------------------------------------------------------------------
  // Digit step
  // ---------------------------------------------------------------------------------------
  logic [REC_W-1:0] st_x;  // shifted remainder with the next bits brought down
  logic [REC_W-1:0] st_y1;
  logic [REC_W-1:0] st_y2;
  logic [REC_W-1:0] st_w1;  // third candidate: X + w1 + w2
  logic [REC_W-1:0] st_w2;
  logic [REC_W-1:0] st_cs_s;
  logic [REC_W-1:0] st_cs_c;
  logic [REC_W-1:0] st_c1;
  logic [REC_W-1:0] st_c2;
  logic [REC_W-1:0] st_c3;
  logic [      1:0] st_q;
  logic [ DV_W-1:0] st_rem;

  // Square root: 8Q + 1 = {Q, 001}, 16Q + 4 = {Q, 0100}; X - 24Q - 9 = X + ~(16Q + 7) + ~(8Q)
  // with 16Q + 7 = {Q, 0111}. Divide: X - 3D = X + ~(3D) + 1. The root has at most 54 bits,
  // so the top bits of Q dropped below are zero.
  always_comb begin
    if (sqrt_r) begin
      st_x  = {1'b0, rem_r[DV_W-3:0], low_r[DV_W-1:DV_W-4]};
      st_y1 = {quo_r, 3'b001};
      st_y2 = {quo_r[DV_W-2:0], 4'b0100};
      st_w1 = ~{quo_r[DV_W-2:0], 4'b0111};
      st_w2 = ~{quo_r, 3'b000};
    end else begin
      st_x  = {1'b0, rem_r, low_r[DV_W-1:DV_W-2]};
      st_y1 = {3'b0, dv_r};
      st_y2 = {2'b0, dv_r, 1'b0};
      st_w1 = ~{1'b0, dv3_r};
      st_w2 = REC_W'(1);
    end
  end

  // 3:2 carry-save stage of the third candidate.
  assign st_cs_s = st_x ^ st_w1 ^ st_w2;
  assign st_cs_c = {
    (st_x[REC_W-2:0] & st_w1[REC_W-2:0]) | (st_x[REC_W-2:0] & st_w2[REC_W-2:0]) |
                    (st_w1[REC_W-2:0] & st_w2[REC_W-2:0]),
    1'b0
  };

  assign st_c1 = st_x - st_y1;
  assign st_c2 = st_x - st_y2;
  assign st_c3 = st_cs_s + st_cs_c;

  // The candidates decrease with k: the digit is the number of non-negative ones.
  always_comb begin
    if (!st_c3[REC_W-1]) begin
      st_q   = 2'd3;
      st_rem = st_c3[DV_W-1:0];
    end else if (!st_c2[REC_W-1]) begin
      st_q   = 2'd2;
      st_rem = st_c2[DV_W-1:0];
    end else if (!st_c1[REC_W-1]) begin
      st_q   = 2'd1;
      st_rem = st_c1[DV_W-1:0];
    end else begin
      st_q   = 2'd0;
      st_rem = st_x[DV_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    valid_nxt = valid_r;
    cnt_nxt   = cnt_r;
    if (load) begin
      valid_nxt = 1'b1;
      cnt_nxt   = ld_cnt;
    end else if (done) begin
      valid_nxt = 1'b0;
    end else if (step) begin
      cnt_nxt = cnt_r - DCNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      cnt_r   <= '0;
    end else begin
      valid_r <= valid_nxt;
      cnt_r   <= cnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------------------
  logic ld_clk;

  pip_icg u_icg_ld (
      .i_clk    (i_clk),
      .i_en     (load),
      .i_test_en(i_scan_en),
      .o_clk    (ld_clk)
  );

  always_ff @(posedge ld_clk) begin
    sqrt_r <= ld_sqrt;
    fin_r  <= ld_fin;
    dv_r   <= ld_dv;
    dv3_r  <= ld_dv3;
  end

  // The recurrence registers load or step on a clock gate open in either case.
  logic rec_clk;

  pip_icg u_icg_rec (
      .i_clk    (i_clk),
      .i_en     (load || step),
      .i_test_en(i_scan_en),
      .o_clk    (rec_clk)
  );

  always_ff @(posedge rec_clk) begin
    if (load) begin
      rem_r <= ld_rem;
      low_r <= ld_low;
      quo_r <= '0;
    end else begin
      rem_r <= st_rem;
      low_r <= sqrt_r ? {low_r[DV_W-5:0], 4'b0} : {low_r[DV_W-3:0], 2'b0};
      quo_r <= {quo_r[DV_W-3:0], st_q};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_admit_ok  = !valid_r || (cnt_r <= ADMIT_DIGITS);
  assign o_fin_valid = done;
  assign o_fin       = fin_r;
  assign o_quo       = quo_r;
  assign o_rem       = rem_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_opd_on_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) load |-> (!valid_r || done))
  else $error("pip_div_rec: load while an element iterates");
  a_cnt_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    cnt_r <= DCNT_W'(DIG_INT_MAX))
  else $error("pip_div_rec: digit counter above 32");
  // The partial remainder stays below the divisor (divide) and within 2Q (square root).
  a_rem_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (valid_r && !sqrt_r && (dv_r != '0)) |-> (rem_r < dv_r))
  else $error("pip_div_rec: partial remainder not below the divisor");
  a_rem_bound_sqrt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (valid_r && sqrt_r) |-> ({1'b0, rem_r} <= {quo_r, 1'b0}))
  else $error("pip_div_rec: square-root remainder above twice the root");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_opd_valid, valid_r}
  ))
  else $error("pip_div_rec: control unknown");
`endif

endmodule
