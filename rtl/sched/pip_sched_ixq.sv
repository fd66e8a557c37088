// pip_sched_ixq: index-readiness query of the scoreboard (read without a scoreboard entry).
//
// The LSU's index reader asks, for the index word its check walk is to read next, whether an
// instruction in the scoreboard still has to write it (RAW at word granularity, segment
// writers by their order keys). The asking instruction has no entry yet and is younger than
// every allocated entry (it is not issued), so every live entry counts; there is no age row.
// Request i_valid/i_word in cycle c (a register of the LSU); it is checked against the
// scoreboard state of the end of c (this cycle's write progress and retirement applied, as on
// a look-ahead hazard port) and the answer is registered: o_wait in c+1 is high when the word
// of c was still pending at the end of c in a live write range. An entry loaded in c (whose
// registered bounds are not yet its own) makes the answer "wait" when it has a write range.
// A word once not pending stays so while the asker is unissued (no older writer is loaded
// later: the LSU asks only once every older instruction has left the IB, and nothing younger
// is issued before the asker), so the answer may be used one cycle after its request.
// Latency: request in c, answer flop in c+1. o_wait is low while no request was made.
module pip_sched_ixq
  import pip_cfg_pkg::*, pip_pkg::*, pip_sched_pkg::*;
(
    // Clock and reset
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // Query of this cycle, answer of the previous cycle's query
    input  logic                                     i_valid,
    input  pip_word_t                                i_word,
    output logic                                     o_wait,
    // Scoreboard state (registered bounds, pointers and live flags; live flags of the next
    // cycle)
    input  logic      [SB_DEPTH-1:0]                 i_wr_live,
    input  logic      [SB_DEPTH-1:0]                 i_wr_live_nxt,
    input  logic      [SB_DEPTH-1:0][  VRF_WORD_W:0] i_wr_ptr,
    input  logic      [SB_DEPTH-1:0]                 i_w_adv,
    input  logic      [SB_DEPTH-1:0][VRF_WORD_W-1:0] i_w_key,
    input  logic      [SB_DEPTH-1:0][VRF_WORD_W-1:0] i_wr_lo,
    input  logic      [SB_DEPTH-1:0][VRF_WORD_W-1:0] i_wr_hi,
    input  pip_fg_k_t [SB_DEPTH-1:0]                 i_fg_k,
    // An entry is loaded in this cycle with a valid write range
    input  logic                                     i_load_wr
);

  localparam int unsigned W = VRF_WORD_W;

  logic [SB_DEPTH-1:0] raw_hit;
  logic                blk;
  logic                wait_r;

  // Pending in a keyed write range at the end of this cycle: at or above the pointer, or above
  // the key written in this cycle (the advance selects), and inside [lo, hi].
  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      logic [W-1:0] key;
      logic         below;
      key = f_key(W'(i_word), i_fg_k[e]);
      below = i_w_adv[e] ? (key > i_w_key[e]) : ({1'b0, key} >= i_wr_ptr[e]);
      raw_hit[e] = i_wr_live_nxt[e] && below && (W'(i_word) >= i_wr_lo[e]) &&
                   (W'(i_word) <= i_wr_hi[e]);
    end
  end

  assign blk = i_valid && ((|raw_hit) || i_load_wr);

  // Control state: reset to "no request", whose answer is no wait.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= 1'b0;
    else wait_r <= blk;
  end

  assign o_wait = wait_r;

`ifndef SYNTHESIS
  // The rule as specified: last cycle's word against the registered state of this cycle (the
  // state of the end of last cycle), unless an entry was loaded last cycle.
  logic      q_valid_r;
  logic      q_load_r;
  pip_word_t q_word_r;
  logic      ref_blk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
      q_load_r  <= 1'b0;
    end else begin
      q_valid_r <= i_valid;
      q_load_r  <= i_load_wr;
    end
    q_word_r <= i_word;
  end

  always_comb begin
    ref_blk = 1'b0;
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      if (i_wr_live[e] && ({1'b0, f_key(
              W'(q_word_r), i_fg_k[e]
          )} >= i_wr_ptr[e]) && (W'(q_word_r) >= i_wr_lo[e]) && (W'(q_word_r) <= i_wr_hi[e])) begin
        ref_blk = 1'b1;
      end
    end
  end

  a_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (q_valid_r && !q_load_r) |-> (o_wait == ref_blk))
  else $error("pip_sched_ixq: registered answer differs from the rule on the registered state");

  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("pip_sched_ixq: query valid unknown");
  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_word))
  else $error("pip_sched_ixq: query word unknown");
`endif

endmodule
