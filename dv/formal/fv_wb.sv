// fv_wb: formal harness of pip_wb's allocation and credits (the test plan, "Formal"). The
// environment is each source's credit counter: it starts with resq_depth(s) credits, a push
// takes one, a credit pulse of pip_wb returns one, and a source pushes only while it holds a
// credit. The control fields of the tokens (instruction, word, lane enables, last), the
// allocation, the scoreboard head and the reset are free; the data, old-destination,
// byte-enable, flag and scalar-result fields are zero, as no proved property reads them (the
// merge and the encoder are checked by the writeback bench). The first cycle is a reset cycle.
// The proved properties are the assertions at the end of pip_wb. The harness adds, per source,
// the invariants that make them inductive (k-induction), read from the result queue and from
// pip_wb's checks by hierarchical name (formal only, no port of the design): occupancy, body
// pointers, credit conservation, and the watched token's record in its queue slot.
module fv_wb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_ram_pkg::*;
(
    // Clock and reset
    input logic                              i_clk,
    input logic                              i_rst_n,
    // Token control fields per source, unconstrained but for the credits
    input logic       [NRES-1:0]             i_valid,
    input pip_sbid_t  [NRES-1:0]             i_sb_id,
    input pip_word_t  [NRES-1:0]             i_word,
    input logic       [NRES-1:0][NLANES-1:0] i_lane_we,
    input logic       [NRES-1:0]             i_last,
    // Scheduler side, unconstrained
    input pip_alloc_t                        i_alloc,
    input pip_sbid_t                         i_sb_head
);

  localparam int unsigned CRED_W = $clog2(RESQ_DEPTH_MAX + 1) + 1;

  // The fields of a stored record above its flags, in pip_wb_resq's order.
  typedef struct packed {
    pip_sbid_t         sb_id;
    pip_word_t         word;
    logic [NLANES-1:0] lane_we;
    pip_eg_t           data;
    logic              last;
  } fv_base_t;
  localparam int unsigned BASE_W = $bits(fv_base_t);

  // Formal-only initial value: the solver starts in a reset cycle.
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  pip_res_t    res                 [NRES];
  logic        res_credit          [NRES];
  pip_vrf_wr_t unused_vrf_wr       [NWCH];
  pip_wprog_t  unused_wprog        [NWCH];
  logic        unused_retire_valid;
  pip_sbid_t   unused_retire_sb;
  logic        unused_cpl_valid;
  pip_cpl_t    unused_cpl;

  for (genvar s = 0; s < NRES; s++) begin : gen_src
    // The source's credit counter.
    logic [CRED_W-1:0] cred_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cred_r <= CRED_W'(resq_depth(s));
      end else begin
        cred_r <= cred_r - CRED_W'(res[s].valid) + CRED_W'(res_credit[s]);
      end
    end

    always_comb begin
      res[s]         = '0;
      res[s].valid   = i_valid[s] && (cred_r != '0);
      res[s].sb_id   = i_sb_id[s];
      res[s].word    = i_word[s];
      res[s].lane_we = i_lane_we[s];
      res[s].last    = i_last[s];
    end

    // -------------------------------------------------------------------------------------
    // Invariants (k-induction). Queue s holds resq_depth(s) tokens: a head register (the
    // bypass register or the body's read register, hd_valid_r) and a body of BODY words in a
    // RAM (body_cnt_r tokens from rd_ptr_r, written at wr_ptr_r, both modulo BODY).
    // -------------------------------------------------------------------------------------
    localparam int unsigned DEPTH = resq_depth(s);
    localparam int unsigned BODY = DEPTH - 1;
    localparam int unsigned INV_W = 8;  // wide enough for every sum below without wrapping
    // Stored record (pip_wb_resq): {sb_id, word, lane_we, data, last} above the flags the source
    // sets (fflags, vxsat); the body is a flop array or tiles of a macro model side by side.
    localparam bit HAS_FF = res_has_fflags(s);
    localparam bit HAS_VX = res_has_vxsat(s);
    localparam int unsigned REC_W = BASE_W + (HAS_FF ? FFLAGS_W : 0) + (HAS_VX ? 1 : 0);
    localparam bit BODY_MACRO = ram_use_macro(BODY, REC_W);
    localparam int BODY_SEL = ram_macro_select(BODY, REC_W);
    localparam int unsigned BODY_TILE_W = (BODY_SEL >= 0) ? RAM_MACRO_WIDTH[BODY_SEL] : 1;
    localparam int unsigned BODY_TILES = (REC_W + BODY_TILE_W - 1) / BODY_TILE_W;

    logic [REC_W-1:0] inv_body[BODY];
    if (BODY_MACRO) begin : gen_body_macro
      for (genvar k = 0; k < BODY; k++) begin : gen_word
        logic [BODY_TILES*BODY_TILE_W-1:0] word;
        for (genvar t = 0; t < BODY_TILES; t++) begin : gen_tile
          assign word[t*BODY_TILE_W+:BODY_TILE_W] =
              u_dut.gen_src[s].u_resq.u_body.gen_macro.u_macro.gen_tile[t].u_ram.mem_r[k];
        end
        assign inv_body[k] = word[REC_W-1:0];
      end
    end else begin : gen_body_flops
      for (genvar k = 0; k < BODY; k++) begin : gen_word
        assign inv_body[k] = u_dut.gen_src[s].u_resq.u_body.gen_flops.u_flops.mem_r[k];
      end
    end

    logic                 inv_hd_valid;
    logic     [INV_W-1:0] inv_body_cnt;
    logic     [INV_W-1:0] inv_rd_ptr;
    logic     [INV_W-1:0] inv_wr_ptr;
    logic     [INV_W-1:0] inv_occ;  // tokens in the queue, as pip_wb's checks count them
    logic     [INV_W-1:0] inv_wr_exp;  // rd_ptr + body count, modulo BODY
    logic                 inv_trk;
    logic     [INV_W-1:0] inv_pos;
    logic     [INV_W-1:0] inv_slot_idx;  // body word of the watched token (position 1 on)
    logic     [REC_W-1:0] inv_slot_rec;
    fv_base_t             inv_slot;

    assign inv_hd_valid = u_dut.gen_src[s].u_resq.hd_valid_r;
    assign inv_body_cnt = INV_W'(u_dut.gen_src[s].u_resq.body_cnt_r);
    assign inv_rd_ptr   = INV_W'(u_dut.gen_src[s].u_resq.rd_ptr_r);
    assign inv_wr_ptr   = INV_W'(u_dut.gen_src[s].u_resq.wr_ptr_r);
    assign inv_occ      = INV_W'(u_dut.gen_src_check[s].chk_occ_r);
    assign inv_trk      = u_dut.gen_src_check[s].chk_trk_r;
    assign inv_pos      = INV_W'(u_dut.gen_src_check[s].chk_pos_r);

    always_comb begin
      inv_wr_exp = inv_rd_ptr + inv_body_cnt;
      if (inv_wr_exp >= INV_W'(BODY)) begin
        inv_wr_exp = inv_wr_exp - INV_W'(BODY);
      end
      inv_slot_idx = inv_rd_ptr + inv_pos - 1'b1;
      if (inv_slot_idx >= INV_W'(BODY)) begin
        inv_slot_idx = inv_slot_idx - INV_W'(BODY);
      end
      // position 0 is the head; pip_wb's a_watch_kept keeps the position below the count
      inv_slot_rec = u_dut.gen_src[s].u_resq.rec_head;
      for (int unsigned k = 0; k < BODY; k++) begin
        if ((inv_pos != '0) && (inv_slot_idx == INV_W'(k))) begin
          inv_slot_rec = inv_body[k];
        end
      end
      inv_slot = fv_base_t'(inv_slot_rec >> (REC_W - BASE_W));
    end

    // The queue's own token count is pip_wb's (pushes minus pops): a push enters the bypass
    // register or the body, a pop takes the head, which the oldest body word refills; the body
    // is only behind a head and never past BODY words (the credits below keep a push off a full
    // queue).
    f_occupancy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inv_occ == (inv_body_cnt + INV_W'(inv_hd_valid))) && (inv_body_cnt <= INV_W'(BODY)) &&
      (inv_hd_valid || (inv_body_cnt == '0)));
    // The body's tokens are the body_cnt_r words from rd_ptr_r; the next is written after them
    // (a body write advances wr_ptr_r, a read rd_ptr_r, each modulo BODY with the count).
    f_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inv_rd_ptr < INV_W'(BODY)) && (inv_wr_ptr == inv_wr_exp));
    // Credit conservation: the source's credits, the tokens in the queue and the credit pulse
    // on its way back add up to the depth (a push moves a credit into the queue, a pop moves a
    // token into the pulse, the pulse returns it to the counter; reset restores the depth).
    f_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (INV_W'(cred_r) + inv_occ + INV_W'(u_dut.credit_r[s])) == INV_W'(DEPTH));
    // The watched token is stored in the slot of its position (the head, or body word
    // rd_ptr + position - 1), with its instruction, word, write enable and last flag: it enters
    // the bypass register at position 0 or body word wr_ptr_r at position count - 1; each pop
    // moves it one position down, and the head takes body word rd_ptr_r through the RAM's read
    // register (which returns the old word on a write to the same word), so the slot changes
    // with the position. Only the tracked fields are compared: no property reads the others.
    f_watch_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !inv_trk || ((inv_slot.sb_id == u_dut.gen_src_check[s].chk_sb_r) &&
      (inv_slot.word == u_dut.gen_src_check[s].chk_word_r) &&
      (inv_slot.last == u_dut.gen_src_check[s].chk_last_r) &&
      ((inv_slot.lane_we != '0) == u_dut.gen_src_check[s].chk_we_r)));
  end

  logic [MBIST_W-1:0] unused_mbist_rdata;

  pip_wb u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_res         (res),
      .o_res_credit  (res_credit),
      .o_vrf_wr      (unused_vrf_wr),
      .o_wprog       (unused_wprog),
      .i_alloc       (i_alloc),
      .i_sb_head     (i_sb_head),
      .o_retire_valid(unused_retire_valid),
      .o_retire_sb   (unused_retire_sb),
      .o_cpl_valid   (unused_cpl_valid),
      .o_cpl         (unused_cpl),
      .i_scan_en     (1'b0),
      .i_mbist_en    ('0),
      .i_mbist_we    (1'b0),
      .i_mbist_addr  ('0),
      .i_mbist_wdata ('0),
      .o_mbist_rdata (unused_mbist_rdata)
  );

endmodule
