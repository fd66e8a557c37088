// pip_perm_red: integer reduction datapath of the permute unit (the PERM specification,
// "Datapaths", integer reductions).
// Function: vredsum, vredand, vredor, vredxor, vredminu, vredmin, vredmaxu, vredmax and the
//   widening sums vwredsumu / vwredsum. Source elements that are inactive or at or above vl
//   are replaced by the operation's identity (widening: adjacent pairs are extended and
//   added); each lane accumulates its word element-wise; after the last source EG the lanes
//   are combined in log2(NLANES) steps, the elements of the remaining word in the halving
//   steps the element width needs (3 - log2 bytes of the width), and vs1's element 0 in a last
//   step, one step per cycle on one set of NLANES / 2 partitioned ALUs. The ready flag for the
//   FIN is raised VRF_RD_LAT - 1 cycles before the last step, so that the FIN's data cycle
//   follows the result at once.
// Latency: D0 identity and pairing, D1 accumulation, then log2(NLANES) + 3 - w + 1 tree steps
//   (w = log2 bytes of the destination width). FIN: pre-token registered at the end of its D0
//   (token on o_res at D0 + 2).
module pip_perm_red
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_scan_en = 1'b0,
    // Step in its data cycle D0, its data and v0 bits
    input  logic                    i_d0_valid,
    input  pip_perm_step_t          i_d0,
    input  pip_eg_t                 i_data,
    input  logic           [DB-1:0] i_v0b,
    // FIN granted (clears the ready flag) and the ready flag
    input  logic                    i_fin_take,
    output logic                    o_ready,
    // Pre-token (registered)
    output pip_perm_pre_t           o_pre,
    // Status
    output logic                    o_idle
);

  localparam int unsigned NT = NL_L2 + 4;  // tree steps
  localparam int unsigned NT_W = $clog2(NT + 1);
  localparam int unsigned HALF_L = NLANES / 2;

  // Partitioned element operation at width w (log2 bytes) on 64-bit words.
  function automatic logic [63:0] f_op(input pip_perm_op_e op, input logic [63:0] a,
                                       input logic [63:0] b, input logic [1:0] w);
    logic [63:0] r;
    r = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (32'(w) == s) begin
        for (int unsigned e = 0; e < (8 >> s); e++) begin
          logic [63:0] ea;
          logic [63:0] eb;
          logic [63:0] z;
          logic [63:0] xf;  // sign bit flipped: signed order as unsigned order
          logic [63:0] yf;
          ea = (a >> (e * (8 << s))) & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - (8 << s)));
          eb = (b >> (e * (8 << s))) & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - (8 << s)));
          xf = ea ^ (64'd1 << ((8 << s) - 1));
          yf = eb ^ (64'd1 << ((8 << s) - 1));
          case (op)
            PERM_REDAND: z = ea & eb;
            PERM_REDOR: z = ea | eb;
            PERM_REDXOR: z = ea ^ eb;
            PERM_REDMINU: z = (ea < eb) ? ea : eb;
            PERM_REDMIN: z = (xf < yf) ? ea : eb;
            PERM_REDMAXU: z = (ea > eb) ? ea : eb;
            PERM_REDMAX: z = (xf > yf) ? ea : eb;
            default: z = ea + eb;
          endcase
          z = z & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - (8 << s)));
          r = r | (z << (e * (8 << s)));
        end
      end
    end
    return r;
  endfunction

  // Identity element of op at width w, replicated over a 64-bit word.
  function automatic logic [63:0] f_ident(input pip_perm_op_e op, input logic [1:0] w);
    logic [63:0] msb;
    case (w)
      2'd0: msb = 64'h8080_8080_8080_8080;
      2'd1: msb = 64'h8000_8000_8000_8000;
      2'd2: msb = 64'h8000_0000_8000_0000;
      default: msb = 64'h8000_0000_0000_0000;
    endcase
    case (op)
      PERM_REDAND, PERM_REDMINU: return '1;
      PERM_REDMIN: return ~msb;
      PERM_REDMAX: return msb;
      default: return '0;
    endcase
  endfunction

  logic go;
  logic widen;
  logic [1:0] u;
  logic [DB-1:0] act;
  logic [NLANES-1:0][63:0] xs;  // source words with identities
  logic [NLANES-1:0][63:0] xw;  // pairs extended and added (widening)
  logic [NLANES-1:0][63:0] x;
  logic a_valid_r;
  // Each datapath uses the step fields of its own kinds only.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_step_t a_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NLANES-1:0][63:0] a_x_r;

  assign go = i_d0_valid && (i_d0.path == PATH_RED);
  assign u = i_d0.eew;
  assign widen = (i_d0.op == PERM_WREDSUMU) || (i_d0.op == PERM_WREDSUM);
  assign act = (i_d0.mask_en ? i_v0b : '1) & f_below_db(i_d0.hi_c);

  // D0: identities for inactive and tail elements; widening pairs.
  always_comb begin
    logic [63:0] id;
    logic [63:0] lo;
    logic [63:0] hi;
    id = '0;
    lo = '0;
    hi = '0;
    xs = '0;
    xw = '0;
    x  = '0;
    for (int unsigned l = 0; l < NLANES; l++) begin
      for (int unsigned s = 0; s < 4; s++) begin
        if (32'(u) == s) begin
          for (int unsigned e = 0; e < (8 >> s); e++) begin
            id = f_ident(i_d0.op, 2'(s));
            for (int unsigned k = 0; k < (8 << s); k++) begin
              xs[l][e*(8<<s)+k] = act[l*(8>>s)+e] ? i_data[l][e*(8<<s)+k] : id[e*(8<<s)+k];
            end
          end
        end
      end
      xw[l] = '0;
      for (int unsigned s = 0; s < 3; s++) begin
        if (32'(u) == s) begin
          for (int unsigned e = 0; e < (4 >> s); e++) begin
            lo = (xs[l] >> (2 * e * (8 << s))) & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - (8 << s)));
            hi = (xs[l] >> ((2 * e + 1) * (8 << s))) & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - (8 << s)));
            if (i_d0.op == PERM_WREDSUM) begin
              lo = 64'($signed(lo << (64 - (8 << s))) >>> (64 - (8 << s)));
              hi = 64'($signed(hi << (64 - (8 << s))) >>> (64 - (8 << s)));
            end
            xw[l] = xw[l] | (((lo + hi) & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - (16 << s)))) <<
                             (e * (16 << s)));
          end
        end
      end
      x[l] = widen ? xw[l] : xs[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= go && (i_d0.kind == K_SRC);
  end

  logic a_clk;

  pip_icg u_icg_a (
      .i_clk    (i_clk),
      .i_en     (go && (i_d0.kind == K_SRC)),
      .i_test_en(i_scan_en),
      .o_clk    (a_clk)
  );

  always_ff @(posedge a_clk) begin
    a_r   <= i_d0;
    a_x_r <= x;
  end

  // D1: per-lane accumulation at the destination width
  logic [NLANES-1:0][63:0] acc_r;
  logic [NLANES-1:0][63:0] acc_nxt;
  logic [1:0] a_w;
  logic a_lastsrc;  // the last source EG: the tree starts

  assign a_lastsrc = (a_r.vj == a_r.jhi);
  assign a_w = ((a_r.op == PERM_WREDSUMU) || (a_r.op == PERM_WREDSUM)) ? (a_r.eew + 2'd1) : a_r.eew;

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      acc_nxt[l] = a_r.first ? a_x_r[l] : f_op(a_r.op, acc_r[l], a_x_r[l], a_w);
    end
  end

  logic acc_clk;

  pip_icg u_icg_acc (
      .i_clk    (i_clk),
      .i_en     (a_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    acc_r <= acc_nxt;
  end

  // Tree: lanes, word halves, vs1 element; one step per cycle.
  logic [63:0] s1_r;
  logic t_busy_r;
  logic [NT_W-1:0] t_lvl_r;
  logic [NLANES-1:0][63:0] t_r;
  logic [NLANES-1:0][63:0] t_nxt;
  pip_perm_op_e t_op_r;
  logic [1:0] t_w_r;
  logic [63:0] res_r;
  logic ready_r;
  logic taken_r;  // the FIN was granted before the last step
  logic t_done;
  logic [NT_W-1:0] t_word_end;  // first level after the in-word steps of the width
  logic [NT_W-1:0] t_lvl_nxt;
  logic [NT_W-1:0] t_left;  // tree steps left, the current one included
  logic early;  // the FIN may be granted: its data cycle comes after the last step

  always_comb begin
    t_nxt = t_r;
    if (32'(t_lvl_r) < NL_L2) begin
      for (int unsigned i = 0; i < HALF_L; i++) begin
        if (i < (NLANES >> (32'(t_lvl_r) + 1))) begin
          t_nxt[i] = f_op(t_op_r, t_r[i], t_r[i+(NLANES>>(32'(t_lvl_r)+1))], t_w_r);
        end
      end
    end else if (32'(t_lvl_r) < NL_L2 + 3) begin
      // Halves of 32, 16, 8 bits while the width is below them
      for (int unsigned m = 0; m < 3; m++) begin
        if ((32'(t_lvl_r) == NL_L2 + m) && ((8 << t_w_r) <= (32 >> m))) begin
          t_nxt[0] = f_op(t_op_r, t_r[0], t_r[0] >> (32 >> m), t_w_r);
        end
      end
    end else begin
      t_nxt[0] = f_op(t_op_r, t_r[0], s1_r, t_w_r);
    end
  end

  assign t_done = t_busy_r && (32'(t_lvl_r) == NT - 1);

  // In-word steps wider than the element are skipped: after the lane steps and the
  // 3 - w needed halvings the next step is the vs1 step.
  assign t_word_end = NT_W'(NL_L2) + NT_W'(2'd3 - t_w_r);
  always_comb begin
    t_lvl_nxt = t_lvl_r + NT_W'(1);
    if (t_lvl_nxt == t_word_end) t_lvl_nxt = NT_W'(NT - 1);
    t_left = (t_lvl_r < t_word_end) ? (t_word_end - t_lvl_r + NT_W'(1)) : NT_W'(1);
  end
  assign early = t_busy_r && (32'(t_left) <= VRF_RD_LAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_busy_r <= 1'b0;
      t_lvl_r  <= '0;
      ready_r  <= 1'b0;
      taken_r  <= 1'b0;
    end else begin
      if (a_valid_r && a_lastsrc) begin
        t_busy_r <= 1'b1;
        t_lvl_r  <= '0;
      end else if (t_done) begin
        t_busy_r <= 1'b0;
      end else if (t_busy_r) begin
        t_lvl_r <= t_lvl_nxt;
      end
      // A FIN granted early (before the last step) leaves no ready flag behind.
      if (t_done) begin
        ready_r <= !(taken_r || i_fin_take);
        taken_r <= 1'b0;
      end else if (i_fin_take) begin
        if (ready_r) ready_r <= 1'b0;
        else taken_r <= 1'b1;
      end
    end
  end

  logic t_start;  // the tree starts on the last source EG
  logic t_en;
  logic t_clk;
  logic res_clk;
  logic vs1_go;
  logic vs1_clk;

  assign t_start = a_valid_r && a_lastsrc;
  assign t_en    = t_start || t_busy_r;
  assign vs1_go  = go && (i_d0.kind == K_VS1);

  pip_icg u_icg_t (
      .i_clk    (i_clk),
      .i_en     (t_en),
      .i_test_en(i_scan_en),
      .o_clk    (t_clk)
  );

  pip_icg u_icg_res (
      .i_clk    (i_clk),
      .i_en     (t_done),
      .i_test_en(i_scan_en),
      .o_clk    (res_clk)
  );

  pip_icg u_icg_vs1 (
      .i_clk    (i_clk),
      .i_en     (vs1_go),
      .i_test_en(i_scan_en),
      .o_clk    (vs1_clk)
  );

  always_ff @(posedge t_clk) begin
    t_r <= t_start ? acc_nxt : t_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (t_start) begin
      t_op_r <= a_r.op;
      t_w_r  <= a_w;
    end
  end

  always_ff @(posedge res_clk) begin
    res_r <= t_nxt[0];
  end

  always_ff @(posedge vs1_clk) begin
    s1_r <= i_data[0];
  end

  assign o_ready = ready_r || (early && !taken_r);
  assign o_idle  = !a_valid_r && !t_busy_r && !ready_r;

  // FIN: the result into element 0 of vd (f_fin_pre, the result merge of both reduction
  // datapaths). The data fields load at a FIN and have no reset; valid and pop_old are control
  // state, cleared by reset and in every cycle without a FIN.
  logic fin;
  assign fin = go && (i_d0.kind == K_FIN);

  pip_perm_pre_t fin_pre;
  pip_perm_pre_t pre_r;  // data fields, on a clock gate enabled by a FIN
  logic          pre_valid_r;
  logic          pre_pop_old_r;
  logic          fin_clk;

  assign fin_pre = f_fin_pre(i_d0, res_r, '0);

  pip_icg u_icg_fin (
      .i_clk    (i_clk),
      .i_en     (fin),
      .i_test_en(i_scan_en),
      .o_clk    (fin_clk)
  );

  always_ff @(posedge fin_clk) begin
    pre_r <= fin_pre;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fin) begin
      pre_valid_r   <= 1'b0;
      pre_pop_old_r <= 1'b0;
    end else begin
      pre_valid_r   <= fin_pre.valid;
      pre_pop_old_r <= fin_pre.pop_old;
    end
  end

  always_comb begin
    o_pre         = pre_r;
    o_pre.valid   = pre_valid_r;
    o_pre.pop_old = pre_pop_old_r;
  end

`ifndef SYNTHESIS
  a_fin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) fin |-> !t_busy_r)
  else $error("pip_perm_red: FIN before the last tree step");
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_fin_take |-> o_ready)
  else $error("pip_perm_red: FIN granted without its result");
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    a_valid_r && a_lastsrc |-> !t_busy_r)
  else $error("pip_perm_red: reduction tree still busy");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {go, a_valid_r, t_busy_r, ready_r}
  ))
  else $error("pip_perm_red: control unknown");
`endif

endmodule : pip_perm_red
