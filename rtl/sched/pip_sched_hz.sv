// pip_sched_hz: one hazard-check port of the scoreboard.
//
// Answers a micro-op request: o_ok is low when an entry older than the requester blocks it by
// RAW (a read word not yet written by a live older writer), WAW (the write word not yet written
// by a live older writer), WAR (the write word not yet read by a live older reader; an
// out-of-order reader keeps its pointer at lo, so it blocks its whole range until done), or the
// v0 rules (the requester reads v0 and an older live entry writes v0; the write word is a v0
// word and an older live entry reads v0). o_ok is high while the request is not valid;
// o_raw_wait / o_war_waw_wait flag a refused request by blocker class (both may be set).
// A word is pending in a range when lo <= word <= hi and its order key (pip_sched_pkg::f_key
// with the entry's key shift, for the write and ROLE_VS3 ranges; the word itself otherwise) is
// at or above the pointer: a segment access passes its words in (EG, field) order.
// AHEAD = 0: combinational from the request i_req (the requester's registered micro-op) and
//   the registered scoreboard state: the key select, one VRF_WORD_W-bit compare per bound, an
//   AND with the requester's age row and an OR over the entries.
// AHEAD = 1 (look-ahead port): i_nxt is the request the requester's hazard stage holds in the
//   next cycle; it is checked against the scoreboard state of the next cycle (this cycle's
//   progress, retirement and load applied: live flags i_*_nxt, pointer advances i_w_*/i_r_*)
//   and the answer is registered, so o_ok and the wait flags are flop outputs in the cycle the
//   micro-op is in the hazard stage, with the same value as the combinational answer.
module pip_sched_hz
  import pip_cfg_pkg::*, pip_pkg::*, pip_sched_pkg::*;
#(
    parameter bit AHEAD = 1'b0
) (
    // Clock and reset
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // Request of this cycle, look-ahead request of the next cycle, answer
    input  pip_hz_req_t                                                i_req,
    input  pip_hz_req_t                                                i_nxt,
    output logic                                                       o_ok,
    output logic                                                       o_raw_wait,
    output logic                                                       o_war_waw_wait,
    // Scoreboard state (registered)
    input  logic        [SB_DEPTH-1:0]                                 i_alloc,
    input  logic        [SB_DEPTH-1:0][  SB_DEPTH-1:0]                 i_older,
    input  logic        [SB_DEPTH-1:0]                                 i_wr_live,
    input  logic        [SB_DEPTH-1:0][  VRF_WORD_W:0]                 i_wr_ptr,
    input  logic        [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 i_wr_lo,
    input  logic        [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 i_wr_hi,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0]                 i_rd_live,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0][  VRF_WORD_W:0] i_rd_ptr,
    input  logic        [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 i_vs3_lo,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0][VRF_WORD_W-1:0] i_rd_hi,
    input  pip_fg_k_t   [SB_DEPTH-1:0]                                 i_fg_k,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_rd,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_rd_live,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_wr_live,
    // Scoreboard state of the next cycle (look-ahead ports only)
    input  logic        [SB_DEPTH-1:0]                                 i_wr_live_nxt,
    input  logic        [SB_DEPTH-1:0]                                 i_w_adv,
    input  logic        [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 i_w_key,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0]                 i_rd_live_nxt,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0]                 i_r_adv,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0][VRF_WORD_W-1:0] i_r_key,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_rd_nxt,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_rd_live_nxt,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_wr_live_nxt
);

  localparam int unsigned W = VRF_WORD_W;

  // The request checked in this cycle and the state it is checked against
  pip_hz_req_t                                   q;
  logic        [SB_DEPTH-1:0]                    wr_live;
  logic        [SB_DEPTH-1:0]                    w_adv;
  logic        [SB_DEPTH-1:0][NROLES-1:0]        rd_live;
  logic        [SB_DEPTH-1:0][NROLES-1:0]        r_adv;
  logic        [SB_DEPTH-1:0]                    v0_rd;
  logic        [SB_DEPTH-1:0]                    v0_rd_live;
  logic        [SB_DEPTH-1:0]                    v0_wr_live;

  logic        [SB_DEPTH-1:0]                    older;  // entries older than the requester
  // The request's words as keys of each entry
  logic        [SB_DEPTH-1:0][NROLES-1:0][W-1:0] rd_key;
  logic        [SB_DEPTH-1:0][     W-1:0]        wr_key;
  logic                                          own_v0_rd;  // the requester reads v0
  logic                                          wr_v0;  // the write word is a word of v0
  logic        [SB_DEPTH-1:0]                    raw_hit;
  logic        [SB_DEPTH-1:0]                    waw_hit;
  logic        [SB_DEPTH-1:0]                    war_hit;
  logic        [SB_DEPTH-1:0]                    v0_rd_hit;
  logic        [SB_DEPTH-1:0]                    v0_wr_hit;
  logic                                          raw_blk;
  logic                                          war_waw_blk;

  // Word not yet passed by a pointer of a range without keys (ROLE_VS2, ROLE_VS1): ptr <= word
  // <= hi (ptr >= lo by construction). When the pointer advances in this cycle it becomes
  // pword + 1, so the test is word > pword; both compares run in parallel and the advance
  // selects (look-ahead ports; adv is 0 otherwise).
  function automatic logic pending(logic [W-1:0] word, logic [W:0] ptr, logic adv,
                                   logic [W-1:0] pword, logic [W-1:0] hi);
    logic below;
    below = adv ? (word > pword) : ({1'b0, word} >= ptr);
    return below && (word <= hi);
  endfunction

  // The same for a keyed range (write, ROLE_VS3): the pointer and pkey count in keys, so the
  // lower bound lo is compared on the word itself.
  function automatic logic pending_key(logic [W-1:0] word, logic [W-1:0] key, logic [W:0] ptr,
                                       logic adv, logic [W-1:0] pkey, logic [W-1:0] lo,
                                       logic [W-1:0] hi);
    logic below;
    below = adv ? (key > pkey) : ({1'b0, key} >= ptr);
    return below && (word >= lo) && (word <= hi);
  endfunction

  if (AHEAD) begin : gen_ahead_state
    assign q          = i_nxt;
    assign wr_live    = i_wr_live_nxt;
    assign w_adv      = i_w_adv;
    assign rd_live    = i_rd_live_nxt;
    assign r_adv      = i_r_adv;
    assign v0_rd      = i_v0_rd_nxt;
    assign v0_rd_live = i_v0_rd_live_nxt;
    assign v0_wr_live = i_v0_wr_live_nxt;
  end else begin : gen_now_state
    assign q          = i_req;
    assign wr_live    = i_wr_live;
    assign w_adv      = '0;
    assign rd_live    = i_rd_live;
    assign r_adv      = '0;
    assign v0_rd      = i_v0_rd;
    assign v0_rd_live = i_v0_rd_live;
    assign v0_wr_live = i_v0_wr_live;
  end

  // The age row: a retiring entry is still in it, but its live flags are already clear.
  assign older     = i_older[q.sb_id];
  assign own_v0_rd = v0_rd[q.sb_id];
  assign wr_v0     = (q.wr_word < W'(EGS_PER_REG));

  // Keys of the request words: per entry a one-hot select among the rotations (wiring)
  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      for (int unsigned r = 0; r < NROLES; r++) rd_key[e][r] = f_key(q.rd_word[r], i_fg_k[e]);
      wr_key[e] = f_key(q.wr_word, i_fg_k[e]);
    end
  end

  // Per entry hits, before the age mask
  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      raw_hit[e] = 1'b0;
      for (int unsigned r = 0; r < NROLES; r++) begin
        if (q.rd_valid[r] && wr_live[e] && pending_key(
                q.rd_word[r],
                rd_key[e][r],
                i_wr_ptr[e],
                w_adv[e],
                i_w_key[e],
                i_wr_lo[e],
                i_wr_hi[e]
            )) begin
          raw_hit[e] = 1'b1;
        end
      end
      waw_hit[e] = q.wr_valid && wr_live[e] && pending_key(
          q.wr_word, wr_key[e], i_wr_ptr[e], w_adv[e], i_w_key[e], i_wr_lo[e], i_wr_hi[e]);
      war_hit[e] = 1'b0;
      for (int unsigned s = 0; s < NROLES; s++) begin
        if (s == 32'(ROLE_VS3)) begin
          if (q.wr_valid && rd_live[e][s] && pending_key(
                  q.wr_word,
                  wr_key[e],
                  i_rd_ptr[e][s],
                  r_adv[e][s],
                  i_r_key[e][s],
                  i_vs3_lo[e],
                  i_rd_hi[e][s]
              )) begin
            war_hit[e] = 1'b1;
          end
        end else if (q.wr_valid && rd_live[e][s] && pending(
                q.wr_word, i_rd_ptr[e][s], r_adv[e][s], i_r_key[e][s], i_rd_hi[e][s]
            )) begin
          war_hit[e] = 1'b1;
        end
      end
      v0_rd_hit[e] = own_v0_rd && v0_wr_live[e];
      v0_wr_hit[e] = q.wr_valid && wr_v0 && v0_rd_live[e];
    end
  end

  assign raw_blk     = q.valid && (|(older & (raw_hit | v0_rd_hit)));
  assign war_waw_blk = q.valid && (|(older & (waw_hit | war_hit | v0_wr_hit)));

  if (AHEAD) begin : gen_ahead_answer
    logic raw_r;
    logic war_waw_r;
    // Control state: reset to "no request", whose answer is ok.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        raw_r     <= 1'b0;
        war_waw_r <= 1'b0;
      end else begin
        raw_r     <= raw_blk;
        war_waw_r <= war_waw_blk;
      end
    end
    assign o_ok           = !(raw_r || war_waw_r);
    assign o_raw_wait     = raw_r;
    assign o_war_waw_wait = war_waw_r;
  end else begin : gen_now_answer
    assign o_ok           = !(raw_blk || war_waw_blk);
    assign o_raw_wait     = raw_blk;
    assign o_war_waw_wait = war_waw_blk;
    logic unused_nxt;
    assign unused_nxt = ^{i_nxt, i_wr_live_nxt, i_w_adv, i_rd_live_nxt, i_r_adv, i_v0_rd_nxt,
                          i_v0_rd_live_nxt, i_v0_wr_live_nxt};
  end

`ifndef SYNTHESIS
  a_req_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid |-> i_alloc[i_req.sb_id])
  else $error("pip_sched_hz: hazard request from an entry that is not allocated");
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_req.valid))
  else $error("pip_sched_hz: request valid unknown");

  if (AHEAD) begin : gen_ahead_chk
    // The rule as specified: the request of this cycle against the registered state.
    logic ref_blk;
    always_comb begin
      ref_blk = 1'b0;
      for (int unsigned e = 0; e < SB_DEPTH; e++) begin
        if (i_req.valid && i_older[i_req.sb_id][e]) begin
          for (int unsigned r = 0; r < NROLES; r++) begin
            if (i_req.rd_valid[r] && i_wr_live[e] && pending_key(
                    i_req.rd_word[r],
                    f_key(
                        i_req.rd_word[r], i_fg_k[e]
                    ),
                    i_wr_ptr[e],
                    1'b0,
                    '0,
                    i_wr_lo[e],
                    i_wr_hi[e]
                )) begin
              ref_blk = 1'b1;
            end
            if (r == 32'(ROLE_VS3)) begin
              if (i_req.wr_valid && i_rd_live[e][r] && pending_key(
                      i_req.wr_word,
                      f_key(
                          i_req.wr_word, i_fg_k[e]
                      ),
                      i_rd_ptr[e][r],
                      1'b0,
                      '0,
                      i_vs3_lo[e],
                      i_rd_hi[e][r]
                  )) begin
                ref_blk = 1'b1;
              end
            end else if (i_req.wr_valid && i_rd_live[e][r] && pending(
                    i_req.wr_word, i_rd_ptr[e][r], 1'b0, '0, i_rd_hi[e][r]
                )) begin
              ref_blk = 1'b1;
            end
          end
          if (i_req.wr_valid && i_wr_live[e] && pending_key(
                  i_req.wr_word,
                  f_key(
                      i_req.wr_word, i_fg_k[e]
                  ),
                  i_wr_ptr[e],
                  1'b0,
                  '0,
                  i_wr_lo[e],
                  i_wr_hi[e]
              )) begin
            ref_blk = 1'b1;
          end
          if (i_v0_rd[i_req.sb_id] && i_v0_wr_live[e]) ref_blk = 1'b1;
          if (i_req.wr_valid && (i_req.wr_word < W'(EGS_PER_REG)) && i_v0_rd_live[e]) begin
            ref_blk = 1'b1;
          end
        end
      end
    end
    // The requester keeps its contract: the hazard stage holds what it announced.
    a_ahead_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (i_req.valid == $past(
        i_nxt.valid
    )) && (!i_req.valid || i_req == $past(
        i_nxt
    )))
    else $error("pip_sched_hz: the request differs from the look-ahead request of last cycle");
    a_ahead_nxt_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nxt.valid |-> i_alloc[i_nxt.sb_id])
    else $error("pip_sched_hz: look-ahead request from an entry that is not allocated");
    // The registered answer equals the combinational rule on the request of the cycle.
    a_ahead_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> (o_ok == !ref_blk))
    else $error("pip_sched_hz: registered answer differs from the hazard rule");
  end
`endif

endmodule
