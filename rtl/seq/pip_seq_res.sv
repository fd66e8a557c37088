// pip_seq_res: result stage of the arithmetic sequencer (the sequencer specification, section
// "Result stage and byte enables").
// Function: on each functional-unit response (all lanes valid together, in request order) it
//   pops the micro-op's metadata and forms its part of the destination word: NORM lane words
//   with byte enables; NARROW 32-bit lane results placed in half (k mod 2) of the word; MASKD
//   per-element bits packed at their position in the mask word; MLOGIC words merged bit by bit.
//   NARROW and MASKD accumulate until the emitting micro-op of the word. Every word is merged
//   with the old destination here (per byte, mask words per bit) and sent with be_new all
//   ones, be_one and old zero.
// Output: o_res, registered: valid in the cycle after the emitting micro-op's response. A
//   credit was taken for it before the micro-op entered the functional unit.
module pip_seq_res
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
#(
    parameter int unsigned CH = 0
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_scan_en = 1'b0,
    // Functional-unit responses
    input  pip_fu_rsp_t i_fu_rsp        [NLANES],
    // Metadata queue head
    input  logic        i_md_valid,
    input  pip_seq_md_t i_md,
    output logic        o_md_pop,
    // Writeback
    output pip_res_t    o_res,
    // Status: a token is in the output register
    output logic        o_busy
);

  localparam int unsigned HALF_W = DLEN / 2;
  localparam int unsigned HALF_B = DLEN_BYTES / 2;
  // Micro-op positions in a mask word that seg can name.
  localparam int unsigned SEG_N = 1 << UOP_K_W;
  // Result modes of the channel's operations (the sequencer specification, "Instruction
  // classes"): ARITH1 produces NORM words only, ARITH2 no mask-logical ones. The logic and
  // accumulators of the other modes are not built.
  localparam bit HAS_NARROW = (CH != 1);
  localparam bit HAS_MASKD = (CH != 1);
  localparam bit HAS_MLOGIC = (CH == 0);

  logic                                       rsp_v;
  logic                                       sel_narrow;
  logic                                       sel_maskd;
  logic                                       sel_mlogic;
  pip_eg_t                                    rdata;
  logic      [    HALF_W-1:0]                 nres;  // narrow lane results, lane 0 lowest
  logic      [           3:0][DLEN_BYTES-1:0] cmp_s;
  logic      [DLEN_BYTES-1:0]                 cmp_bits;  // MASKD result bits of the micro-op
  logic                                       cur_vx;
  logic      [  FFLAGS_W-1:0]                 cur_ff;
  logic                                       half;
  // NORM byte enables
  logic      [DLEN_BYTES-1:0]                 nb_new;
  logic      [DLEN_BYTES-1:0]                 nb_one;
  // NARROW
  logic      [    HALF_B-1:0]                 hb_new;
  logic      [    HALF_B-1:0]                 hb_one;
  logic      [      DLEN-1:0]                 nw_base_d;
  logic      [DLEN_BYTES-1:0]                 nw_base_n;
  logic      [DLEN_BYTES-1:0]                 nw_base_o;
  logic      [      DLEN-1:0]                 nw_d;
  logic      [DLEN_BYTES-1:0]                 nw_n;
  logic      [DLEN_BYTES-1:0]                 nw_o;
  // MASKD and MLOGIC
  logic      [DLEN_BYTES-1:0]                 ch_v;  // micro-op bits: value unless kept old
  logic      [DLEN_BYTES-1:0]                 ch_k;  // micro-op bits: keep the old bit
  logic      [     SEG_N-1:0]                 seg_oh;  // chunk seg of the mask word
  logic      [     SEG_N-1:0]                 seg_ge;  // chunks at or above seg
  logic      [           3:0][      DLEN-1:0] pos_s;
  logic      [           3:0][      DLEN-1:0] above_s;
  logic      [           3:0][      DLEN-1:0] rep_v_s;
  logic      [           3:0][      DLEN-1:0] rep_k_s;
  logic      [      DLEN-1:0]                 pos;
  logic      [      DLEN-1:0]                 above;
  logic      [      DLEN-1:0]                 rep_v;
  logic      [      DLEN-1:0]                 rep_k;
  logic      [      DLEN-1:0]                 mk_base_v;
  logic      [      DLEN-1:0]                 mk_base_k;
  logic      [      DLEN-1:0]                 mk_v;
  logic      [      DLEN-1:0]                 mk_k;
  logic      [      DLEN-1:0]                 ml_n;
  logic      [      DLEN-1:0]                 ml_o;
  logic      [      DLEN-1:0]                 bit_merged;
  // Accumulators
  logic      [      DLEN-1:0]                 acc_d_r;
  logic      [      DLEN-1:0]                 acc_k_r;
  logic      [DLEN_BYTES-1:0]                 acc_nn_r;
  logic      [DLEN_BYTES-1:0]                 acc_no_r;
  logic                                       vx_pend_r;
  logic      [  FFLAGS_W-1:0]                 ff_pend_r;
  // Token
  logic      [      DLEN-1:0]                 tok_d;
  logic      [DLEN_BYTES-1:0]                 tok_n;
  logic      [DLEN_BYTES-1:0]                 tok_o;
  logic      [      DLEN-1:0]                 byte_merged;
  logic      [      DLEN-1:0]                 old_flat;
  logic                                       tok_v;
  logic                                       res_valid_r;
  pip_sbid_t                                  res_sb_r;
  pip_word_t                                  res_word_r;
  logic                                       res_we_r;
  logic      [      DLEN-1:0]                 res_data_r;
  logic                                       res_last_r;
  logic                                       res_vxsat_r;
  logic      [  FFLAGS_W-1:0]                 res_fflags_r;

  assign rsp_v      = i_fu_rsp[0].valid;
  assign sel_narrow = HAS_NARROW && (i_md.mode == SEQ_NARROW);
  assign sel_maskd  = HAS_MASKD && (i_md.mode == SEQ_MASKD);
  assign sel_mlogic = HAS_MLOGIC && (i_md.mode == SEQ_MLOGIC);
  assign o_md_pop   = rsp_v;
  assign half       = i_md.seg[0];

  for (genvar l = 0; l < NLANES; l++) begin : gen_gather
    assign rdata[l]       = i_fu_rsp[l].data;
    assign nres[32*l+:32] = i_fu_rsp[l].data[31:0];
  end

  always_comb begin
    cur_vx = 1'b0;
    cur_ff = '0;
    for (int l = 0; l < NLANES; l++) begin
      cur_vx = cur_vx | (|i_fu_rsp[l].vxsat);
      cur_ff = cur_ff | i_fu_rsp[l].fflags;
    end
  end

  // MASKD bits: lane l's n = 8 >> eew bits are bits [l*n +: n] of the micro-op.
  for (genvar s = 0; s < 4; s++) begin : gen_cmp
    localparam int unsigned N = EL_SLOTS >> s;
    logic [NLANES-1:0][N-1:0] lane_bits;
    for (genvar l = 0; l < NLANES; l++) begin : gen_l
      assign lane_bits[l] = i_fu_rsp[l].ebit[N-1:0];
    end
    assign cmp_s[s] = DLEN_BYTES'(lane_bits);
  end
  assign cmp_bits = cmp_s[i_md.eew];

  // ---------------------------------------------------------------------------------------
  // NORM: byte b takes the status of element b >> eew.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < DLEN_BYTES; b++) begin
      nb_new[b] = i_md.el_new[b>>i_md.eew];
      nb_one[b] = i_md.el_one[b>>i_md.eew];
    end
  end

  // ---------------------------------------------------------------------------------------
  // NARROW: destination elements are eew - 1 wide; the micro-op fills half `half`.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < HALF_B; b++) begin
      hb_new[b] = i_md.el_new[b>>(i_md.eew-2'd1)];
      hb_one[b] = i_md.el_one[b>>(i_md.eew-2'd1)];
    end
  end

  always_comb begin
    if (i_md.word_first) begin
      // Lower half before the first micro-op is prestart; upper half after a last h = 0
      // micro-op is tail.
      nw_base_d = '0;
      nw_base_n = '0;
      nw_base_o = (!half && i_md.vta) ? {{HALF_B{1'b1}}, {HALF_B{1'b0}}} : '0;
    end else begin
      nw_base_d = acc_d_r;
      nw_base_n = acc_nn_r;
      nw_base_o = acc_no_r;
    end
    if (half) begin
      nw_d = {nres, nw_base_d[HALF_W-1:0]};
      nw_n = {hb_new, nw_base_n[HALF_B-1:0]};
      nw_o = {hb_one, nw_base_o[HALF_B-1:0]};
    end else begin
      nw_d = {nw_base_d[DLEN-1:HALF_W], nres};
      nw_n = {nw_base_n[DLEN_BYTES-1:HALF_B], hb_new};
      nw_o = {nw_base_o[DLEN_BYTES-1:HALF_B], hb_one};
    end
  end

  // ---------------------------------------------------------------------------------------
  // MASKD: EPE = DLEN_BYTES >> eew bits in chunk seg of the mask word (bits [seg*EPE +: EPE]).
  // No shifter: bit i belongs to chunk i >> log2(EPE) and takes micro-op bit i mod EPE, fixed
  // wires per element width, so each bit selects among four widths and then between the
  // micro-op and the accumulator. A bit is kept as (keep-old, value): keep-old for prestart
  // and undisturbed inactive bits, else the value (result bit, or 1 for agnostic and tail).
  // ---------------------------------------------------------------------------------------
  assign ch_v = cmp_bits | ~i_md.el_new;
  assign ch_k = ~i_md.el_new & ~i_md.el_one;

  always_comb begin
    for (int unsigned c = 0; c < SEG_N; c++) begin
      seg_oh[c] = (i_md.seg == UOP_K_W'(c));
      seg_ge[c] = (UOP_K_W'(c) >= i_md.seg);
    end
  end

  for (genvar w = 0; w < 4; w++) begin : gen_w
    localparam int unsigned EPE_L2 = DLENB_L2 - w;
    for (genvar i = 0; i < DLEN; i++) begin : gen_bit
      localparam int unsigned C = i >> EPE_L2;
      localparam int unsigned J = i & ((1 << EPE_L2) - 1);
      if (C < SEG_N) begin : gen_in
        assign pos_s[w][i]   = seg_oh[C];
        assign above_s[w][i] = seg_ge[C];
      end else begin : gen_out
        assign pos_s[w][i]   = 1'b0;
        assign above_s[w][i] = 1'b1;
      end
      assign rep_v_s[w][i] = ch_v[J];
      assign rep_k_s[w][i] = ch_k[J];
    end
  end

  assign pos   = pos_s[i_md.eew];
  assign above = above_s[i_md.eew];
  assign rep_v = rep_v_s[i_md.eew];
  assign rep_k = rep_k_s[i_md.eew];

  always_comb begin
    if (i_md.word_first) begin
      // Bits below the first micro-op are prestart (old), bits above the last are tail (1).
      mk_base_v = '1;
      mk_base_k = ~above;
    end else begin
      mk_base_v = acc_d_r;
      mk_base_k = acc_k_r;
    end
    mk_v = (pos & rep_v) | (~pos & mk_base_v);
    mk_k = (pos & rep_k) | (~pos & mk_base_k);
  end

  // MLOGIC: body bits [lo_c, hi_c) new, bits at or above hi_c (vl) one, below lo_c old.
  assign ml_o = {DLEN{1'b1}} << i_md.hi_c;
  assign ml_n = ({DLEN{1'b1}} << i_md.lo_c) & ~ml_o;

  always_comb begin
    if (sel_mlogic) begin
      bit_merged = (ml_n & rdata) | (~ml_n & ml_o) | (~ml_n & ~ml_o & i_md.old);
    end else begin
      bit_merged = (mk_k & i_md.old) | (~mk_k & mk_v);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Accumulators and pending flags
  // ---------------------------------------------------------------------------------------
  // Each accumulator bank loads on its own clock gate (pip_icg) enabled by its load condition.
  logic acc_nw_en;
  logic acc_mk_en;
  logic acc_d_en;
  logic acc_d_clk;
  logic acc_nw_clk;
  logic acc_mk_clk;

  assign acc_nw_en = rsp_v && sel_narrow;
  assign acc_mk_en = rsp_v && !sel_narrow && sel_maskd;
  assign acc_d_en  = acc_nw_en || acc_mk_en;

  pip_icg u_icg_acc_d (
      .i_clk    (i_clk),
      .i_en     (acc_d_en),
      .i_test_en(i_scan_en),
      .o_clk    (acc_d_clk)
  );

  pip_icg u_icg_acc_nw (
      .i_clk    (i_clk),
      .i_en     (acc_nw_en),
      .i_test_en(i_scan_en),
      .o_clk    (acc_nw_clk)
  );

  pip_icg u_icg_acc_mk (
      .i_clk    (i_clk),
      .i_en     (acc_mk_en),
      .i_test_en(i_scan_en),
      .o_clk    (acc_mk_clk)
  );

  always_ff @(posedge acc_d_clk) begin
    acc_d_r <= sel_narrow ? nw_d : mk_v;
  end

  always_ff @(posedge acc_nw_clk) begin
    acc_nn_r <= nw_n;
    acc_no_r <= nw_o;
  end

  always_ff @(posedge acc_mk_clk) begin
    acc_k_r <= mk_k;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vx_pend_r <= 1'b0;
      ff_pend_r <= '0;
    end else if (rsp_v) begin
      vx_pend_r <= i_md.emit ? 1'b0 : (vx_pend_r | cur_vx);
      ff_pend_r <= i_md.emit ? '0 : (ff_pend_r | cur_ff);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Token
  // ---------------------------------------------------------------------------------------
  // NORM and NARROW words are merged with the old destination per byte here, so the token
  // leaves with be_new set for every byte of a written word and no old word or ones enables
  // (constant fields: no register behind them). Mask words are merged bit by bit above.
  assign old_flat = i_md.old;

  always_comb begin
    if (sel_maskd || sel_mlogic) begin
      tok_d = bit_merged;
      tok_n = '1;
      tok_o = '0;
    end else if (sel_narrow) begin
      tok_d = nw_d;
      tok_n = nw_n;
      tok_o = nw_o;
    end else begin
      tok_d = rdata;
      tok_n = nb_new;
      tok_o = nb_one;
    end
    for (int b = 0; b < DLEN_BYTES; b++) begin
      if (tok_n[b]) begin
        byte_merged[8*b+:8] = tok_d[8*b+:8];
      end else if (tok_o[b]) begin
        byte_merged[8*b+:8] = 8'hFF;
      end else begin
        byte_merged[8*b+:8] = old_flat[8*b+:8];
      end
    end
  end

  assign tok_v = rsp_v && i_md.emit;

  // Output register: only the fields that vary (a written word has every lane and byte enabled,
  // a completion token none; old, be_one and xres are zero).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= tok_v;
    end
  end

  logic res_clk;

  pip_icg u_icg_res (
      .i_clk    (i_clk),
      .i_en     (tok_v),
      .i_test_en(i_scan_en),
      .o_clk    (res_clk)
  );

  always_ff @(posedge res_clk) begin
    res_sb_r     <= i_md.sb_id;
    res_word_r   <= i_md.wd;
    res_we_r     <= !i_md.empty;
    res_data_r   <= byte_merged;
    res_last_r   <= i_md.last;
    // Flags only where the channel's units set them (the writeback stores no others).
    res_vxsat_r  <= res_has_vxsat(CH) && (vx_pend_r | cur_vx);
    res_fflags_r <= res_has_fflags(CH) ? (ff_pend_r | cur_ff) : '0;
  end

  always_comb begin
    o_res         = '0;
    o_res.valid   = res_valid_r;
    o_res.sb_id   = res_sb_r;
    o_res.word    = res_word_r;
    o_res.lane_we = {NLANES{res_we_r}};
    o_res.data    = res_data_r;
    o_res.be_new  = {(NLANES * LANE_BYTES) {res_we_r}};
    o_res.last    = res_last_r;
    o_res.fflags  = res_fflags_r;
    o_res.vxsat   = res_vxsat_r;
  end
  assign o_busy = res_valid_r;

`ifndef SYNTHESIS
  for (genvar l = 1; l < NLANES; l++) begin : gen_a_lanes
    a_lanes_together :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
      i_fu_rsp[l].valid == i_fu_rsp[0].valid)
    else $error("pip_seq_res: lane responses not aligned");
  end
  a_rsp_has_md :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) rsp_v |-> i_md_valid)
  else $error("pip_seq_res: functional-unit response without a micro-op");
  a_mode_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    rsp_v |-> ((i_md.mode == SEQ_NORM) || sel_narrow || sel_maskd || sel_mlogic))
  else $error("pip_seq_res: result mode that this channel's operations do not produce");
  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(rsp_v))
  else $error("pip_seq_res: response valid unknown");
`endif

endmodule
