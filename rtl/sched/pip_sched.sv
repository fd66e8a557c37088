// pip_sched: in-order issue and scoreboard of Pipit-VPU.
//
// Issue: takes the oldest committed, resolved IB entry (i_iss_valid/o_iss_ready) when a
// scoreboard entry is free and the two-entry issue buffer has room; o_iss_ready depends on
// registers only. o_unit_valid (one-hot) and o_iss come from the buffer's output register and
// are held until i_unit_ready: issue latency one cycle, one instruction per cycle back to back.
// o_alloc pulses in the cycle after the IB handshake.
// Scoreboard: SB_DEPTH entries, allocated at the tail and freed at the head (i_retire_*).
// An entry's word ranges are computed in the IB handshake cycle and loaded at the end of the
// o_alloc cycle; progress (i_rprog, i_wprog) and retirement of cycle t are visible from t+1.
// A read progress with i_rprog_nosb (a read made for no scoreboard entry) is ignored.
// Hazard checks: NHZ ports, each answered in the cycle of its request (o_hz_ok): RAW, WAR, WAW
// against older entries at word granularity (a segment access's field groups by order keys,
// so they chain per field group), and the v0 rules. A look-ahead port (HZ_AHEAD)
// takes in i_hz_nxt the request of the next cycle and answers from a register: the check runs
// one cycle ahead against the next state; the other ports answer combinationally from i_hz_req
// and the registered state. Both give the same answer in the same cycle.
// Index query (pip_sched_ixq): i_ixq_valid/i_ixq_word of cycle c, o_ixq_wait in c+1 (a flop):
// the word is still to be written by a live entry (a read for an instruction not yet issued).
// o_sb_head and o_sb_empty are flop outputs; o_stall reports the events of the previous cycle.
// Specification: the scheduler specification, "Scheduler (pip_sched)".
module pip_sched
  import pip_cfg_pkg::*, pip_pkg::*, pip_sched_pkg::*;
#(
    // Hazard ports whose requester presents the look-ahead request (bit = HZ_* port number)
    parameter logic [NHZ-1:0] HZ_AHEAD = NHZ'((1 << HZ_ARITH0) | (1 << HZ_ARITH1) |
                                              (1 << HZ_ARITH2) | (1 << HZ_PERM))
) (
    // Clock and reset
    input  logic        i_clk,
    input  logic        i_rst_n,
    // IB: oldest committed, resolved entry
    input  logic        i_iss_valid,
    input  pip_tag_t    i_iss_tag,
    input  pip_ibent_t  i_iss_ent,
    input  pip_vl_t     i_iss_vl,
    input  logic        i_iss_partial,
    output logic        o_iss_ready,
    input  logic        i_ib_wait,
    // Units: issue and allocation broadcast
    output logic        o_unit_valid  [NUNITS],
    input  logic        i_unit_ready  [NUNITS],
    output pip_iss_t    o_iss,
    output pip_alloc_t  o_alloc,
    // Hazard checks, one per micro-op requester
    input  pip_hz_req_t i_hz_req      [   NHZ],
    input  pip_hz_req_t i_hz_nxt      [   NHZ],
    output logic        o_hz_ok       [   NHZ],
    // Index query of the LSU: a read word of an instruction without an entry (registered answer)
    input  logic        i_ixq_valid,
    input  pip_word_t   i_ixq_word,
    output logic        o_ixq_wait,
    // Progress: granted VRF reads, VRF writes and completion tokens
    input  pip_rprog_t  i_rprog       [   NRQ],
    input  logic        i_rprog_nosb  [   NRQ],
    input  pip_wprog_t  i_wprog       [  NWCH],
    // Retirement of the head entry (from the writeback)
    input  logic        i_retire_valid,
    input  pip_sbid_t   i_retire_sb,
    // Status
    output pip_sbid_t   o_sb_head,
    output logic        o_sb_empty,
    output pip_stall_t  o_stall
);

  localparam int unsigned W = VRF_WORD_W;

  // Issue stage to scoreboard
  logic                                           acc;
  logic                                           sb_full;
  pip_sbid_t                                      sb_tail;
  pip_iss_t                                       iss;
  pip_alloc_t                                     alloc;
  pip_stall_t                                     stall_iss;

  // Ranges of the instruction allocated in the previous cycle, loaded into its entry
  logic                                           wr_vld;
  pip_word_t                                      wr_lo;
  pip_word_t                                      wr_hi;
  pip_fg_k_t                                      fg_k;
  logic       [  NROLES-1:0]                      rd_vld;
  logic       [  NROLES-1:0]                      rd_ord;
  logic       [  NROLES-1:0][       W-1:0]        rd_lo;
  logic       [  NROLES-1:0][       W-1:0]        rd_hi;
  logic                                           v0_rd;
  logic                                           v0_wr;

  // Scoreboard state
  logic       [SB_DEPTH-1:0]                      sb_alloc;
  logic       [SB_DEPTH-1:0][SB_DEPTH-1:0]        sb_older;
  logic       [SB_DEPTH-1:0]                      sb_wr_live;
  logic       [SB_DEPTH-1:0][         W:0]        sb_wr_ptr;
  logic       [SB_DEPTH-1:0][       W-1:0]        sb_wr_lo;
  logic       [SB_DEPTH-1:0][       W-1:0]        sb_wr_hi;
  logic       [SB_DEPTH-1:0][  NROLES-1:0]        sb_rd_live;
  logic       [SB_DEPTH-1:0][  NROLES-1:0][  W:0] sb_rd_ptr;
  logic       [SB_DEPTH-1:0][       W-1:0]        sb_vs3_lo;
  logic       [SB_DEPTH-1:0][  NROLES-1:0][W-1:0] sb_rd_hi;
  pip_fg_k_t  [SB_DEPTH-1:0]                      sb_fg_k;
  logic       [SB_DEPTH-1:0]                      sb_v0_rd;
  logic       [SB_DEPTH-1:0]                      sb_v0_rd_live;
  logic       [SB_DEPTH-1:0]                      sb_v0_wr_live;
  // Scoreboard state of the next cycle, for the look-ahead ports
  logic       [SB_DEPTH-1:0]                      sb_wr_live_nxt;
  logic       [SB_DEPTH-1:0]                      sb_w_adv;
  logic       [SB_DEPTH-1:0][       W-1:0]        sb_w_key;
  logic       [SB_DEPTH-1:0][  NROLES-1:0]        sb_rd_live_nxt;
  logic       [SB_DEPTH-1:0][  NROLES-1:0]        sb_r_adv;
  logic       [SB_DEPTH-1:0][  NROLES-1:0][W-1:0] sb_r_key;
  logic       [SB_DEPTH-1:0]                      sb_v0_rd_nxt;
  logic       [SB_DEPTH-1:0]                      sb_v0_rd_live_nxt;
  logic       [SB_DEPTH-1:0]                      sb_v0_wr_live_nxt;

  // Hazard ports
  logic       [     NHZ-1:0]                      hz_raw_wait;
  logic       [     NHZ-1:0]                      hz_war_waw_wait;
  pip_stall_t                                     stall_nxt;
  pip_stall_t                                     stall_r;

  // -----------------------------------------------------------------------------------------
  // Issue stage
  // -----------------------------------------------------------------------------------------
  pip_sched_issue u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_iss_valid  (i_iss_valid),
      .i_iss_tag    (i_iss_tag),
      .i_iss_ent    (i_iss_ent),
      .i_iss_vl     (i_iss_vl),
      .i_iss_partial(i_iss_partial),
      .o_iss_ready  (o_iss_ready),
      .i_ib_wait    (i_ib_wait),
      .i_sb_full    (sb_full),
      .i_sb_tail    (sb_tail),
      .o_acc        (acc),
      .o_unit_valid (o_unit_valid),
      .i_unit_ready (i_unit_ready),
      .o_iss        (iss),
      .o_alloc      (alloc),
      .o_ld_wr_vld  (wr_vld),
      .o_ld_wr_lo   (wr_lo),
      .o_ld_fg_k    (fg_k),
      .o_ld_wr_hi   (wr_hi),
      .o_ld_rd_vld  (rd_vld),
      .o_ld_rd_ord  (rd_ord),
      .o_ld_rd_lo   (rd_lo),
      .o_ld_rd_hi   (rd_hi),
      .o_ld_v0_rd   (v0_rd),
      .o_ld_v0_wr   (v0_wr),
      .o_stall_iss  (stall_iss)
  );

  assign o_iss   = iss;
  assign o_alloc = alloc;

  // -----------------------------------------------------------------------------------------
  // Scoreboard state
  // -----------------------------------------------------------------------------------------
  pip_sched_sb u_sb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_acc           (acc),
      .o_tail          (sb_tail),
      .o_full          (sb_full),
      .i_load          (alloc.valid),
      .i_load_sb       (alloc.sb_id),
      .i_ld_wr_vld     (wr_vld),
      .i_ld_wr_lo      (wr_lo),
      .i_ld_fg_k       (fg_k),
      .i_ld_wr_hi      (wr_hi),
      .i_ld_rd_vld     (rd_vld),
      .i_ld_rd_ord     (rd_ord),
      .i_ld_rd_lo      (rd_lo),
      .i_ld_rd_hi      (rd_hi),
      .i_ld_v0_rd      (v0_rd),
      .i_ld_v0_wr      (v0_wr),
      .i_rprog         (i_rprog),
      .i_rprog_nosb    (i_rprog_nosb),
      .i_wprog         (i_wprog),
      .i_retire_valid  (i_retire_valid),
      .i_retire_sb     (i_retire_sb),
      .o_head          (o_sb_head),
      .o_empty         (o_sb_empty),
      .o_alloc         (sb_alloc),
      .o_older         (sb_older),
      .o_wr_live       (sb_wr_live),
      .o_wr_ptr        (sb_wr_ptr),
      .o_wr_lo         (sb_wr_lo),
      .o_wr_hi         (sb_wr_hi),
      .o_rd_live       (sb_rd_live),
      .o_rd_ptr        (sb_rd_ptr),
      .o_vs3_lo        (sb_vs3_lo),
      .o_rd_hi         (sb_rd_hi),
      .o_fg_k          (sb_fg_k),
      .o_v0_rd         (sb_v0_rd),
      .o_v0_rd_live    (sb_v0_rd_live),
      .o_v0_wr_live    (sb_v0_wr_live),
      .o_wr_live_nxt   (sb_wr_live_nxt),
      .o_w_adv         (sb_w_adv),
      .o_w_key         (sb_w_key),
      .o_rd_live_nxt   (sb_rd_live_nxt),
      .o_r_adv         (sb_r_adv),
      .o_r_key         (sb_r_key),
      .o_v0_rd_nxt     (sb_v0_rd_nxt),
      .o_v0_rd_live_nxt(sb_v0_rd_live_nxt),
      .o_v0_wr_live_nxt(sb_v0_wr_live_nxt)
  );

  // -----------------------------------------------------------------------------------------
  // Hazard-check ports
  // -----------------------------------------------------------------------------------------
  for (genvar p = 0; p < NHZ; p++) begin : gen_hz
    pip_sched_hz #(
        .AHEAD(HZ_AHEAD[p])
    ) u_hz (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_req           (i_hz_req[p]),
        .i_nxt           (i_hz_nxt[p]),
        .o_ok            (o_hz_ok[p]),
        .o_raw_wait      (hz_raw_wait[p]),
        .o_war_waw_wait  (hz_war_waw_wait[p]),
        .i_alloc         (sb_alloc),
        .i_older         (sb_older),
        .i_wr_live       (sb_wr_live),
        .i_wr_ptr        (sb_wr_ptr),
        .i_wr_lo         (sb_wr_lo),
        .i_wr_hi         (sb_wr_hi),
        .i_rd_live       (sb_rd_live),
        .i_rd_ptr        (sb_rd_ptr),
        .i_vs3_lo        (sb_vs3_lo),
        .i_rd_hi         (sb_rd_hi),
        .i_fg_k          (sb_fg_k),
        .i_v0_rd         (sb_v0_rd),
        .i_v0_rd_live    (sb_v0_rd_live),
        .i_v0_wr_live    (sb_v0_wr_live),
        .i_wr_live_nxt   (sb_wr_live_nxt),
        .i_w_adv         (sb_w_adv),
        .i_w_key         (sb_w_key),
        .i_rd_live_nxt   (sb_rd_live_nxt),
        .i_r_adv         (sb_r_adv),
        .i_r_key         (sb_r_key),
        .i_v0_rd_nxt     (sb_v0_rd_nxt),
        .i_v0_rd_live_nxt(sb_v0_rd_live_nxt),
        .i_v0_wr_live_nxt(sb_v0_wr_live_nxt)
    );
  end

  // Index query: RAW against every live entry, against the state of the end of the cycle
  pip_sched_ixq u_ixq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_ixq_valid),
      .i_word       (i_ixq_word),
      .o_wait       (o_ixq_wait),
      .i_wr_live    (sb_wr_live),
      .i_wr_live_nxt(sb_wr_live_nxt),
      .i_wr_ptr     (sb_wr_ptr),
      .i_w_adv      (sb_w_adv),
      .i_w_key      (sb_w_key),
      .i_wr_lo      (sb_wr_lo),
      .i_wr_hi      (sb_wr_hi),
      .i_fg_k       (sb_fg_k),
      .i_load_wr    (alloc.valid && wr_vld)
  );

  // -----------------------------------------------------------------------------------------
  // Stall events, registered (reported one cycle late)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    stall_nxt              = stall_iss;
    stall_nxt.raw_wait     = |hz_raw_wait;
    stall_nxt.war_waw_wait = |hz_war_waw_wait;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= '0;
    end else begin
      stall_r <= stall_nxt;
    end
  end

  assign o_stall = stall_r;

`ifndef SYNTHESIS
  logic [NUNITS-1:0] unit_valid_vec;
  for (genvar u = 0; u < NUNITS; u++) begin : gen_uv
    assign unit_valid_vec[u] = o_unit_valid[u];
  end
  a_unit_valid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unit_valid_vec))
  else $error("pip_sched: o_unit_valid is not one-hot");
  a_issue_payload_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|unit_valid_vec) |-> sb_alloc[iss.sb_id])
  else $error("pip_sched: issued instruction without a scoreboard entry");
  a_empty_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sb_empty == (sb_alloc == '0))
  else $error("pip_sched: o_sb_empty inconsistent with the allocated entries");
`endif

endmodule
