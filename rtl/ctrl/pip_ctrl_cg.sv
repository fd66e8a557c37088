// pip_ctrl_cg: control of the per-lane clock gates (one pip_icg per pip_lane, in the one
// clock domain). A lane's gate closes on its own whenever no instruction and no unit can need
// the lane:
// - idle in cycle t: the VRF initialization is done, the IB holds no entry, no dispatch is
//   offered, the scoreboard holds no instruction, and every lane user holds nothing: the
//   ARITH0 sequencer, the ARITH1 and ARITH2 sequencers, PERM and the LSU (whose index reader
//   still reads the VRF for a walk killed after its instruction left the IB); lane 0 also
//   needs the host scalar port idle and no scalar request offered;
// - lane L is off in cycle t+1 (o_lane_off[L], a flop) when LANE_CG.EN[L] is set and the lane
//   is idle in cycle t.
// Wake-up: a dispatch (or a scalar request) offered in cycle t opens the gate for the edge
// that ends t+1; the instruction reaches the decoder in t+1 and a lane no earlier than its
// issue, several cycles later, so no instruction waits for the gate. Lane 0 opens for a
// scalar request before its slot (two cycles after its handshake at the earliest).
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
    // Work: dispatch offered (pin), IB empty (pip_hif), scoreboard empty (pip_sched)
    input  logic              i_disp_valid,
    input  logic              i_ib_empty,
    input  logic              i_sb_empty,
    // Lane users hold nothing: ARITH0 (pip_seq), ARITH1 and ARITH2 (pip_cluster_top), PERM,
    // LSU (each unit's o_idle)
    input  logic              i_a0_idle,
    input  logic              i_cl_vec_idle,
    input  logic              i_perm_idle,
    input  logic              i_lsu_idle,
    // VRF initialization after reset has finished
    input  logic              i_vrf_init_done,
    // Host scalar port: request offered (top-level pin), cluster control idle
    input  logic              i_sreq_valid,
    input  logic              i_cl_idle,
    // MBIST access in progress
    input  logic              i_mbist_en,
    // Gate enables and state
    output logic [NLANES-1:0] o_lane_clk_en,
    output logic [NLANES-1:0] o_lane_off
);

  logic              users_idle;
  logic              vec_idle;
  logic              scalar_busy;
  logic [NLANES-1:0] off_r;
  logic [NLANES-1:0] off_nxt;

  assign users_idle  = i_a0_idle && i_cl_vec_idle && i_perm_idle && i_lsu_idle;
  assign vec_idle    = i_vrf_init_done && i_ib_empty && !i_disp_valid && i_sb_empty && users_idle;
  assign scalar_busy = i_sreq_valid || !i_cl_idle;

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      off_nxt[l] = i_cg_en[l] && vec_idle && !((l == 0) && scalar_busy);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_r <= '0;
    end else begin
      off_r <= off_nxt;
    end
  end

  assign o_lane_clk_en = ~off_r | {NLANES{i_mbist_en}};
  assign o_lane_off    = off_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_off_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (off_r != '0) |-> $past(vec_idle))
  else $error("pip_ctrl_cg: a lane clock gated after a cycle with work for the lanes");
  a_open_on_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid |=> (off_r == '0))
  else $error("pip_ctrl_cg: a lane clock gated in the cycle after a dispatch was offered");
  a_off_lane0_scalar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sreq_valid |=> !off_r[0])
  else $error("pip_ctrl_cg: lane 0 gated in the cycle after a scalar request was offered");
  a_off_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (off_r & ~$past(i_cg_en)) == '0)
  else $error("pip_ctrl_cg: a lane clock gated without its LANE_CG.EN bit");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_cg_en,
        i_disp_valid,
        i_ib_empty,
        i_sb_empty,
        i_a0_idle,
        i_cl_vec_idle,
        i_perm_idle,
        i_lsu_idle,
        i_vrf_init_done,
        i_sreq_valid,
        i_cl_idle,
        i_mbist_en
      }
  ))
  else $error("pip_ctrl_cg: control input unknown");
`endif

endmodule : pip_ctrl_cg
