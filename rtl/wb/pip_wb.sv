// pip_wb: writeback. Result queues of the NRES sources, write-channel allocation, SECDED
// encode, write progress and in-order retirement (pip_wb_retire).
// Sources push i_res[s] without ready into a resq_depth(s)-entry queue (pip_wb_resq), which
//   applies the merge (be_new ? data : be_one ? 8'hFF : old) at the push and stores the merged
//   token; each source holds that many credits and gets one back per o_res_credit[s] pulse.
// Allocation (cycle a): channel c serves bank c; among the queue heads whose word[1:0] is c,
//   the oldest instruction (age = (sb_id - i_sb_head) mod SB_DEPTH, ties to the lower source
//   index) is taken. Completion tokens (no lane enabled) take their channel like a write.
//   In the same cycle the granted head is encoded (pip_secded_enc) into the channel register.
// Write cycle (a+1): o_vrf_wr[c] (valid only when a lane is written), o_wprog[c] (every token),
//   o_res_credit[s]; the retirement table takes the token's flags at the end of a+1.
// Retirement: o_retire_* from a+2 at the earliest, o_cpl_* one cycle after the retirement.
// MBIST: o_mbist_rdata is the body read data of the queue of the last MBIST access that selected
//   a queue, one cycle after a read (zero before any).
module pip_wb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Result sources (index = pip_unit_e)
    input  pip_res_t                       i_res         [NRES],
    output logic                           o_res_credit  [NRES],
    // VRF write channels and write progress (channel c writes bank c)
    output pip_vrf_wr_t                    o_vrf_wr      [NWCH],
    output pip_wprog_t                     o_wprog       [NWCH],
    // Scheduler: allocation, age reference, retirement
    input  pip_alloc_t                     i_alloc,
    input  pip_sbid_t                      i_sb_head,
    output logic                           o_retire_valid,
    output pip_sbid_t                      o_retire_sb,
    // Completion to the host
    output logic                           o_cpl_valid,
    output pip_cpl_t                       o_cpl,
    // Test: scan shift and MBIST of the queue bodies (i_mbist_en[s]: queue s owns the access)
    input  logic                           i_scan_en,
    input  logic        [        NRES-1:0] i_mbist_en,
    input  logic                           i_mbist_we,
    input  logic        [MBIST_ADDR_W-1:0] i_mbist_addr,
    input  logic        [     MBIST_W-1:0] i_mbist_wdata,
    output logic        [     MBIST_W-1:0] o_mbist_rdata
);

  localparam int unsigned SRC_IDX_W = $clog2(NRES);

  if (NWCH != NBANKS) begin : gen_wch_check
    $error("pip_wb: write channel c serves bank c, so NWCH must equal NBANKS");
  end
  if (SB_DEPTH != (1 << SB_IDX_W)) begin : gen_sb_depth_check
    $error("pip_wb: SB_DEPTH must be a power of two (age is taken modulo 2**SB_IDX_W)");
  end
  for (genvar s = 0; s < NRES; s++) begin : gen_resq_check
    if (resq_depth(s) < 3) begin : gen_depth
      $error("pip_wb: every result queue needs at least 3 entries (head and a 2-word body)");
    end
  end

  // ---------------------------------------------------------------------------------------
  // Result queues
  // ---------------------------------------------------------------------------------------
  pip_wb_tok_t                             head          [NRES];
  logic        [   NRES-1:0]               head_valid;
  logic        [   NRES-1:0]               pop;
  logic        [   NRES-1:0]               q_full;
  logic        [   NRES-1:0][SB_IDX_W-1:0] age;
  logic        [   NRES-1:0][ MBIST_W-1:0] q_mbist_rdata;
  logic        [   NRES-1:0]               mbist_sel_r;
  logic        [MBIST_W-1:0]               mbist_rdata;

  for (genvar s = 0; s < NRES; s++) begin : gen_src
    pip_wb_resq #(
        .DEPTH     (resq_depth(s)),
        .HAS_FFLAGS(res_has_fflags(s)),
        .HAS_VXSAT (res_has_vxsat(s))
    ) u_resq (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_res        (i_res[s]),
        .o_head_valid (head_valid[s]),
        .o_head       (head[s]),
        .i_pop        (pop[s]),
        .o_full       (q_full[s]),
        .i_scan_en    (i_scan_en),
        .i_mbist_en   (i_mbist_en[s]),
        .i_mbist_we   (i_mbist_we),
        .i_mbist_addr (i_mbist_addr),
        .i_mbist_wdata(i_mbist_wdata),
        .o_mbist_rdata(q_mbist_rdata[s])
    );

    assign age[s] = head[s].sb_id - i_sb_head;
  end

  // MBIST read data: the queue of the last MBIST access (the queue wrappers hold their read data).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbist_sel_r <= '0;
    end else if (!i_scan_en && (i_mbist_en != '0)) begin
      mbist_sel_r <= i_mbist_en;
    end
  end

  always_comb begin
    mbist_rdata = '0;
    for (int s = 0; s < NRES; s++) begin
      mbist_rdata |= mbist_sel_r[s] ? q_mbist_rdata[s] : '0;
    end
  end

  assign o_mbist_rdata = mbist_rdata;

  // ---------------------------------------------------------------------------------------
  // Allocation, select and encode (cycle a) into the channel registers
  // ---------------------------------------------------------------------------------------
  logic [NWCH-1:0][NRES-1:0] ch_req;
  logic [NWCH-1:0][NRES-1:0] ch_gnt;
  logic [NWCH-1:0]           ch_valid;

  always_comb begin
    pop = '0;
    for (int unsigned c = 0; c < NWCH; c++) begin
      pop |= ch_gnt[c];
    end
  end

  // Channel registers: control (valid, write) reset, payload loaded with the grant.
  logic        [    NWCH-1:0] wst_valid_r;
  logic        [    NWCH-1:0] wst_we_r;
  pip_sbid_t                  wst_sb_r     [NWCH];
  pip_word_t                  wst_word_r   [NWCH];
  logic        [  NLANES-1:0] wst_lane_we_r[NWCH];
  pip_eg_ecc_t                wst_code_r   [NWCH];
  logic        [    NWCH-1:0] wst_last_r;
  logic        [FFLAGS_W-1:0] wst_fflags_r [NWCH];
  logic        [    NWCH-1:0] wst_vxsat_r;
  logic        [    XLEN-1:0] wst_xres     [NWCH];

  for (genvar c = 0; c < NWCH; c++) begin : gen_ch
    logic        [SRC_IDX_W-1:0] unused_idx;
    pip_sbid_t                   sel_sb;
    pip_word_t                   sel_word;
    logic        [   NLANES-1:0] sel_lane_we;
    pip_eg_t                     sel_data;
    logic                        sel_last;
    logic        [ FFLAGS_W-1:0] sel_fflags;
    logic                        sel_vxsat;
    pip_eg_ecc_t                 sel_code;

    for (genvar s = 0; s < NRES; s++) begin : gen_req
      assign ch_req[c][s] = head_valid[s] && (head[s].word[BANK_W-1:0] == BANK_W'(c));
    end

    pip_arb_age #(
        .N    (NRES),
        .AGE_W(SB_IDX_W)
    ) u_ch_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ch_req[c]),
        .i_age      (age),
        .o_grant    (ch_gnt[c]),
        .o_grant_idx(unused_idx),
        .o_valid    (ch_valid[c])
    );

    // One-hot select of the granted head.
    always_comb begin
      sel_sb      = '0;
      sel_word    = '0;
      sel_lane_we = '0;
      sel_data    = '0;
      sel_last    = 1'b0;
      sel_fflags  = '0;
      sel_vxsat   = 1'b0;
      for (int unsigned s = 0; s < NRES; s++) begin
        sel_sb |= ch_gnt[c][s] ? head[s].sb_id : '0;
        sel_word |= ch_gnt[c][s] ? head[s].word : '0;
        sel_lane_we |= ch_gnt[c][s] ? head[s].lane_we : '0;
        sel_data |= ch_gnt[c][s] ? head[s].data : '0;
        sel_last |= ch_gnt[c][s] && head[s].last;
        sel_fflags |= ch_gnt[c][s] ? head[s].fflags : '0;
        sel_vxsat |= ch_gnt[c][s] && head[s].vxsat;
      end
    end

    for (genvar l = 0; l < NLANES; l++) begin : gen_enc
      pip_secded_enc u_enc (
          .i_data(sel_data[l]),
          .o_code(sel_code[l])
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wst_valid_r[c] <= 1'b0;
        wst_we_r[c]    <= 1'b0;
      end else begin
        wst_valid_r[c] <= ch_valid[c];
        wst_we_r[c]    <= ch_valid[c] && (sel_lane_we != '0);
      end
    end

    always_ff @(posedge i_clk) begin
      if (ch_valid[c]) begin
        wst_sb_r[c]      <= sel_sb;
        wst_word_r[c]    <= sel_word;
        wst_lane_we_r[c] <= sel_lane_we;
        wst_code_r[c]    <= sel_code;
        wst_last_r[c]    <= sel_last;
        wst_fflags_r[c]  <= sel_fflags;
        wst_vxsat_r[c]   <= sel_vxsat;
      end
    end

    // A token without lane writes carries its scalar result in lane 0 (data bits of the
    // codeword); a token with lane writes has no scalar result.
    assign wst_xres[c] = wst_we_r[c] ? '0 : XLEN'(wst_code_r[c][0][LANE_W-1:0]);

    // Write cycle outputs
    always_comb begin
      o_vrf_wr[c].valid   = wst_we_r[c];
      o_vrf_wr[c].word    = wst_word_r[c];
      o_vrf_wr[c].lane_we = wst_lane_we_r[c];
      o_vrf_wr[c].data    = wst_code_r[c];
      o_wprog[c].valid    = wst_valid_r[c];
      o_wprog[c].sb_id    = wst_sb_r[c];
      o_wprog[c].we       = wst_we_r[c];
      o_wprog[c].word     = wst_word_r[c];
      o_wprog[c].last     = wst_last_r[c];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Credits: one pulse per token that left its queue, in the token's write cycle
  // ---------------------------------------------------------------------------------------
  logic [NRES-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= pop;
    end
  end

  for (genvar s = 0; s < NRES; s++) begin : gen_credit
    assign o_res_credit[s] = credit_r[s];
  end

  // ---------------------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------------------
  pip_wb_retire u_retire (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_sb_head     (i_sb_head),
      .i_wprog       (o_wprog),
      .i_fflags      (wst_fflags_r),
      .i_vxsat       (wst_vxsat_r),
      .i_xres        (wst_xres),
      .o_retire_valid(o_retire_valid),
      .o_retire_sb   (o_retire_sb),
      .o_cpl_valid   (o_cpl_valid),
      .o_cpl         (o_cpl)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // pip_wb's checks also run in the formal proof of the allocation and credits (dv/formal), which
  // reads the design as synthesized (SYNTHESIS defined) with FORMAL defined.
`ifndef SYNTHESIS
  `define PIP_WB_CHECKS
`elsif FORMAL
  `define PIP_WB_CHECKS
`endif
`ifdef PIP_WB_CHECKS
  // Every check is one expression, so the formal proof takes these same assertions.
  localparam int unsigned OCC_W = $clog2(RESQ_DEPTH_MAX + 1) + 1;

  for (genvar s = 0; s < NRES; s++) begin : gen_src_check
    localparam logic [OCC_W-1:0] DEPTH_S = OCC_W'(resq_depth(s));

    // Per-source copies of the unpacked arrays (the formal reader takes no array element in an
    // assertion).
    logic chk_push;
    logic chk_credit;
    assign chk_push   = i_res[s].valid;
    assign chk_credit = o_res_credit[s];

    // Tokens in the queue (pushes minus pops) and tokens whose credit has not returned.
    logic [OCC_W-1:0] chk_occ_r;
    logic [OCC_W-1:0] chk_held;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        chk_occ_r <= '0;
      end else begin
        chk_occ_r <= chk_occ_r + OCC_W'(chk_push) - OCC_W'(pop[s]);
      end
    end
    assign chk_held = chk_occ_r + OCC_W'(credit_r[s]);

    // A queue head is taken by at most one write channel (the one of its bank).
    logic [NWCH-1:0] src_gnt;
    for (genvar c = 0; c < NWCH; c++) begin : gen_src_gnt
      assign src_gnt[c] = ch_gnt[c][s];
    end

    // Heads of the same bank that must be taken before this one: older, or as old with a lower
    // source index. Ages are computed here again, so that a fault in the allocation's ages
    // shows.
    logic [NRES-1:0] chk_before;
    for (genvar j = 0; j < NRES; j++) begin : gen_before
      pip_sbid_t chk_age_j;
      pip_sbid_t chk_age_s;
      assign chk_age_j = head[j].sb_id - i_sb_head;
      assign chk_age_s = head[s].sb_id - i_sb_head;
      assign chk_before[j] = head_valid[j] &&
          (head[j].word[BANK_W-1:0] == head[s].word[BANK_W-1:0]) &&
          ((chk_age_j < chk_age_s) || ((chk_age_j == chk_age_s) && (j < s)));
    end

    // Watched token: a checker that follows one token of this source from its push to its
    // write cycle; chk_pos_r counts the tokens ahead of it in the queue. In simulation the next
    // token is watched whenever none is; in the formal proof chk_start is free, so every token
    // can be the watched one.
    logic                   chk_start;
    logic                   chk_trk_r;
    logic       [OCC_W-1:0] chk_pos_r;
    pip_sbid_t              chk_sb_r;
    pip_word_t              chk_word_r;
    logic                   chk_last_r;
    logic                   chk_we_r;
    logic                   chk_head;  // the watched token is taken in this cycle
    logic                   chk_wcyc_r;  // the watched token's write cycle
    pip_wprog_t             chk_wprog;
`ifdef FORMAL
    (* anyseq *) logic chk_free;
    assign chk_start = chk_free;
`else
    assign chk_start = 1'b1;
`endif
    assign chk_head = chk_trk_r && pop[s] && (chk_pos_r == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        chk_trk_r  <= 1'b0;
        chk_pos_r  <= '0;
        chk_wcyc_r <= 1'b0;
      end else begin
        chk_wcyc_r <= chk_head;
        if (!chk_trk_r) begin
          chk_trk_r <= chk_push && chk_start;
          chk_pos_r <= chk_occ_r - OCC_W'(pop[s]);
        end else begin
          chk_trk_r <= !chk_head;
          chk_pos_r <= chk_pos_r - OCC_W'(pop[s]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!chk_trk_r && chk_push) begin
        chk_sb_r   <= i_res[s].sb_id;
        chk_word_r <= i_res[s].word;
        chk_last_r <= i_res[s].last;
        chk_we_r   <= (i_res[s].lane_we != '0);
      end
    end

    always_comb begin
      chk_wprog = o_wprog[0];
      for (int unsigned c = 0; c < NWCH; c++) begin
        if (chk_word_r[BANK_W-1:0] == BANK_W'(c)) begin
          chk_wprog = o_wprog[c];
        end
      end
    end

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(chk_push && q_full[s]))
    else $error("pip_wb: source %0d pushed into a full result queue (credit error)", s);
    // The queue's status follows its token count.
    a_occupancy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (chk_occ_r <= DEPTH_S) && (head_valid[s] == (chk_occ_r != '0)) &&
      (q_full[s] == (chk_occ_r == DEPTH_S)))
    else $error("pip_wb: queue %0d status differs from its token count", s);
    // Credit conservation: the source holds resq_depth(s) minus the tokens in the queue and the
    // credits on their way back, so these never exceed the queue depth.
    a_credit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_held <= DEPTH_S)
    else $error("pip_wb: source %0d has more tokens and credits out than its queue depth", s);
    a_pop_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !pop[s] || head_valid[s])
    else $error("pip_wb: queue %0d popped while empty", s);
    a_one_channel_per_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (src_gnt & (src_gnt - 1'b1)) == '0)
    else $error("pip_wb: queue %0d head granted to more than one write channel", s);
    // Oldest first: a head that no other head of its bank must precede is taken.
    a_oldest_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !head_valid[s] || (chk_before != '0) || pop[s])
    else $error("pip_wb: queue %0d holds the oldest head of its bank and is not served", s);
    // No token lost: the watched one is still in the queue behind chk_pos_r tokens.
    a_watch_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !chk_trk_r || (chk_pos_r < chk_occ_r))
    else $error("pip_wb: watched token of source %0d lost", s);
    // In order, once: the watched token is written on its bank's channel, with its instruction,
    // word, write enable and last flag, and its credit returns, in the cycle after it leaves
    // the queue.
    a_token_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !chk_wcyc_r || (chk_wprog.valid && (chk_wprog.sb_id == chk_sb_r) &&
      (chk_wprog.word == chk_word_r) && (chk_wprog.last == chk_last_r) &&
      (chk_wprog.we == chk_we_r) && chk_credit))
    else $error("pip_wb: token of source %0d not written in order on its channel", s);
`ifndef FORMAL
    // X check: the formal model is two-valued.
    a_push_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(chk_push))
    else $error("pip_wb: source %0d valid unknown", s);
`endif
  end

  for (genvar c = 0; c < NWCH; c++) begin : gen_ch_check
    logic [BANK_W-1:0] chk_wst_bank;
    assign chk_wst_bank = wst_word_r[c][BANK_W-1:0];
    a_one_grant_per_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (ch_gnt[c] & (ch_gnt[c] - 1'b1)) == '0)
    else $error("pip_wb: channel %0d granted to two queue heads", c);
    a_grant_of_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (ch_gnt[c] & ~ch_req[c]) == '0)
    else $error("pip_wb: channel %0d granted to a head of another bank", c);
    a_bank_of_channel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wst_valid_r[c] || (chk_wst_bank == BANK_W'(c)))
    else $error("pip_wb: channel %0d writes another bank", c);
  end
  `undef PIP_WB_CHECKS
`endif

`ifndef SYNTHESIS
  // One-hot select: one queue at most owns an MBIST access.
  a_mbist_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_mbist_en))
  else $error("pip_wb: MBIST access selects more than one queue");
`endif

endmodule
