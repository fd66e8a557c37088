// pip_sched_hz: one hazard-check port of the scoreboard.
//
// Answers a micro-op request (i_req) in the same cycle: o_ok is low when an entry older than
// the requester blocks it by RAW (a read word not yet written by a live older writer), WAW
// (the write word not yet written by a live older writer), WAR (the write word not yet read
// by a live older reader; an out-of-order reader keeps its pointer at lo, so it blocks its
// whole range until done), or the v0 rules (the requester reads v0 and an older live entry
// writes v0; the write word is a v0 word and an older live entry reads v0).
// Latency: combinational from the registered request and registered scoreboard state:
// one VRF_WORD_W-bit compare per bound, an AND with the requester's age row and an OR over
// the entries. o_ok is high while the request is not valid. o_raw_wait / o_war_waw_wait
// flag a refused request by blocker class (both may be set).
module pip_sched_hz
  import pip_cfg_pkg::*, pip_pkg::*;
(
    // Clock and reset (assertions only)
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // Request and answer
    input  pip_hz_req_t                                                i_req,
    output logic                                                       o_ok,
    output logic                                                       o_raw_wait,
    output logic                                                       o_war_waw_wait,
    // Scoreboard state (registered)
    input  logic        [SB_DEPTH-1:0]                                 i_alloc,
    input  logic        [SB_DEPTH-1:0][  SB_DEPTH-1:0]                 i_older,
    input  logic        [SB_DEPTH-1:0]                                 i_wr_live,
    input  logic        [SB_DEPTH-1:0][  VRF_WORD_W:0]                 i_wr_ptr,
    input  logic        [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 i_wr_hi,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0]                 i_rd_live,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0][  VRF_WORD_W:0] i_rd_ptr,
    input  logic        [SB_DEPTH-1:0][    NROLES-1:0][VRF_WORD_W-1:0] i_rd_hi,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_rd,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_rd_live,
    input  logic        [SB_DEPTH-1:0]                                 i_v0_wr_live
);

  localparam int unsigned W = VRF_WORD_W;

  logic [SB_DEPTH-1:0] older;  // entries older than the requester
  logic                own_v0_rd;  // the requester reads v0 as mask or carry
  logic                wr_v0;  // the write word is a word of v0
  logic [SB_DEPTH-1:0] raw_hit;
  logic [SB_DEPTH-1:0] waw_hit;
  logic [SB_DEPTH-1:0] war_hit;
  logic [SB_DEPTH-1:0] v0_rd_hit;
  logic [SB_DEPTH-1:0] v0_wr_hit;
  logic                raw_blk;
  logic                war_waw_blk;

  // Word not yet passed by a pointer: ptr <= word <= hi (ptr >= lo by construction).
  function automatic logic pending(logic [W-1:0] word, logic [W:0] ptr, logic [W-1:0] hi);
    return ({1'b0, word} >= ptr) && (word <= hi);
  endfunction

  assign older     = i_older[i_req.sb_id];
  assign own_v0_rd = i_v0_rd[i_req.sb_id];
  assign wr_v0     = (i_req.wr_word < W'(EGS_PER_REG));

  // Per entry hits, before the age mask
  always_comb begin
    for (int unsigned e = 0; e < SB_DEPTH; e++) begin
      raw_hit[e] = 1'b0;
      for (int unsigned r = 0; r < NROLES; r++) begin
        if (i_req.rd_valid[r] && i_wr_live[e] && pending(
                i_req.rd_word[r], i_wr_ptr[e], i_wr_hi[e]
            )) begin
          raw_hit[e] = 1'b1;
        end
      end
      waw_hit[e] = i_req.wr_valid && i_wr_live[e] &&
          pending(i_req.wr_word, i_wr_ptr[e], i_wr_hi[e]);
      war_hit[e] = 1'b0;
      for (int unsigned s = 0; s < NROLES; s++) begin
        if (i_req.wr_valid && i_rd_live[e][s] && pending(
                i_req.wr_word, i_rd_ptr[e][s], i_rd_hi[e][s]
            )) begin
          war_hit[e] = 1'b1;
        end
      end
      v0_rd_hit[e] = own_v0_rd && i_v0_wr_live[e];
      v0_wr_hit[e] = i_req.wr_valid && wr_v0 && i_v0_rd_live[e];
    end
  end

  assign raw_blk        = i_req.valid && (|(older & (raw_hit | v0_rd_hit)));
  assign war_waw_blk    = i_req.valid && (|(older & (waw_hit | war_hit | v0_wr_hit)));
  assign o_ok           = !(raw_blk || war_waw_blk);
  assign o_raw_wait     = raw_blk;
  assign o_war_waw_wait = war_waw_blk;

`ifndef SYNTHESIS
  a_req_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid |-> i_alloc[i_req.sb_id])
  else $error("pip_sched_hz: hazard request from an entry that is not allocated");
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_req.valid))
  else $error("pip_sched_hz: request valid unknown");
`endif

endmodule
