// pip_ctrl_cg: control of the per-lane clock gates (one pip_icg per pip_lane, in the one
// clock domain). A lane's gate closes only while the block is quiesced and drained, so no
// instruction is in flight in any lane and none can enter one:
// - drained: set in the second consecutive cycle of a quiesce acknowledge while the quiesce
//   request is high and the VRF initialization is done; cleared in the cycle the request
//   falls. Two acknowledges in a row exclude a dispatch in the cycle the request rose.
// - lane L is off in cycle t+1 (o_lane_off[L], a flop) when in cycle t LANE_CG.EN[L] is set
//   and the block is drained (including the update of cycle t); lane 0 also needs the host
//   scalar port idle and no scalar request offered, so a scalar request opens lane 0 in the
//   cycle after it is offered, before it reaches the lane (two cycles after its handshake).
// - the request falling in cycle k opens every gate for the edge that ends k+1; dispatch is
//   ready at k+1 at the earliest (pip_hif registers the request), so dispatch is held in
//   every cycle in which a lane is off.
// o_lane_clk_en[L] = !o_lane_off[L] || i_mbist_en (the functional enable of lane L's gate;
// MBIST accesses reach the banks in the cycle of the inputs). Scan enable opens the gates at
// the gate itself. A reset clears every off flag at its first edge, so the lanes see the
// later reset edges (reset is held at least two cycles).
module pip_ctrl_cg
  import pip_cfg_pkg::*;
(
    // Clock and reset
    input  logic              i_clk,
    input  logic              i_rst_n,
    // LANE_CG.EN (bit L for lane L)
    input  logic [NLANES-1:0] i_cg_en,
    // Quiesce: effective request (pin or register bit), acknowledge of pip_hif
    input  logic              i_quiesce_req,
    input  logic              i_quiesce_ack,
    // VRF initialization after reset has finished
    input  logic              i_vrf_init_done,
    // Host scalar port: request offered (top-level pin), cluster control idle
    input  logic              i_sreq_valid,
    input  logic              i_cl_idle,
    // MBIST access in progress
    input  logic              i_mbist_en,
    // Dispatch ready of pip_hif (assertions only)
    input  logic              i_disp_ready,
    // Gate enables and state
    output logic [NLANES-1:0] o_lane_clk_en,
    output logic [NLANES-1:0] o_lane_off
);

  logic              ack_r;
  logic              drained_r;
  logic              drained_nxt;
  logic              scalar_busy;
  logic [NLANES-1:0] off_r;
  logic [NLANES-1:0] off_nxt;

  assign drained_nxt = i_quiesce_req && i_vrf_init_done && (drained_r || (i_quiesce_ack && ack_r));
  assign scalar_busy = i_sreq_valid || !i_cl_idle;

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      off_nxt[l] = i_cg_en[l] && drained_nxt && !((l == 0) && scalar_busy);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r     <= 1'b0;
      drained_r <= 1'b0;
      off_r     <= '0;
    end else begin
      ack_r     <= i_quiesce_ack;
      drained_r <= drained_nxt;
      off_r     <= off_nxt;
    end
  end

  assign o_lane_clk_en = ~off_r | {NLANES{i_mbist_en}};
  assign o_lane_off    = off_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_off_disp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (off_r != '0) |-> !i_disp_ready)
  else $error("pip_ctrl_cg: dispatch ready while a lane clock is gated");
  a_off_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (off_r != '0) |-> ($past(
      i_quiesce_req
  ) && $past(
      drained_nxt
  )))
  else $error("pip_ctrl_cg: a lane clock gated without a drained quiesce");
  a_off_lane0_scalar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (off_r[0] && i_sreq_valid) |=> !off_r[0])
  else $error("pip_ctrl_cg: lane 0 stays gated with a scalar request offered");
  a_open_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_quiesce_req |=> (off_r == '0))
  else $error("pip_ctrl_cg: a lane clock gated after the quiesce request fell");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cg_en, i_quiesce_req, i_quiesce_ack, i_vrf_init_done, i_sreq_valid, i_cl_idle, i_mbist_en}
  ))
  else $error("pip_ctrl_cg: control input unknown");
`endif

endmodule : pip_ctrl_cg
