// pip_perm_rdq: launched-step queue, VRF read request, token-order gate and read delay line of
// the permute and reduction unit (the PERM specification, "Launched steps, VRF reads and
// ordering").
// Function: launched steps wait in a RDQ_DEPTH-entry queue; the head with a read drives o_rreq
//   until i_rgnt, a head without a read passes by itself (self-grant). An emitting head passes
//   only when its token would leave after every token already scheduled (VRF_RD_LAT + lc >
//   rem); a FIN waits for its reduction result. Granted steps run through VRF_RD_LAT delay
//   registers and reach the datapaths in cycle D0 with their read data.
// Handshakes: push valid/ready (ready = not full, registered); o_rreq held until granted;
//   o_gnt_valid pulses for every grant (real or self).
// Latency: a step pushed in cycle t is at the head from t+1; grant in cycle g gives D0 in
//   g + VRF_RD_LAT. One grant per cycle.
module pip_perm_rdq
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 2
) (
    // Clock and reset
    input  logic           i_clk,
    input  logic           i_rst_n,
    // Launched steps
    input  logic           i_push,
    input  pip_perm_step_t i_step,
    output logic           o_ready,
    // VRF read request (requester RQ_PERM)
    output pip_vrf_rreq_t  o_rreq,
    input  logic           i_rgnt,
    // Reduction results ready for their FIN
    input  logic           i_red_ready,
    input  logic           i_fred_ready,
    // Granted step (real or self-grant), this cycle
    output logic           o_gnt_valid,
    output pip_perm_step_t o_gnt,
    // Step one cycle before its data cycle, and the step of the data cycle D0
    output logic           o_pre_valid,
    output pip_perm_step_t o_pre,
    output logic           o_d0_valid,
    output pip_perm_step_t o_d0,
    // Status
    output logic           o_empty
);

  localparam int unsigned RQ_CNT_W = $clog2(RDQ_DEPTH + 1);

  if (RDQ_DEPTH < 2) begin : gen_depth_check
    $error("pip_perm_rdq: RDQ_DEPTH must be at least 2");
  end
  if (VRF_RD_LAT < 2) begin : gen_lat_check
    $error("pip_perm_rdq: the look-ahead step needs VRF_RD_LAT >= 2");
  end
  if (VRF_RD_LAT + 32'(LC_SLIDE) >= 2 ** REM_W) begin : gen_rem_check
    $error("pip_perm_rdq: REM_W too small for the longest token latency");
  end

  logic                            head_valid;
  pip_perm_step_t                  head;
  logic           [  RQ_CNT_W-1:0] count;
  logic                            full;
  logic                            empty;
  logic                            gate;
  logic                            pop;
  logic           [     REM_W-1:0] rem_r;
  logic           [VRF_RD_LAT-1:0] dl_valid_r;
  pip_perm_step_t                  dl_r       [VRF_RD_LAT];
  logic                            emitting;

  pip_fifo #(
      .DEPTH     (RDQ_DEPTH),
      .T         (pip_perm_step_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push),
      .o_push_ready(o_ready),
      .i_push_data (i_step),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head),
      .o_count     (count),
      .o_full      (full),
      .o_empty     (empty)
  );

  // Order gate: rem counts down to the cycle of the last scheduled token; both terms only
  // become true while the head waits, so a shown request stays valid.
  assign emitting = head.emit || head.maybe;
  always_comb begin
    gate = 1'b1;
    if (emitting && ((REM_W'(VRF_RD_LAT) + REM_W'(head.lc)) <= rem_r)) gate = 1'b0;
    if (head.wait_res) begin
      if ((head.path == PATH_RED) && !i_red_ready) gate = 1'b0;
      if ((head.path == PATH_FRED) && !i_fred_ready) gate = 1'b0;
    end
  end

  always_comb begin
    o_rreq       = '0;
    o_rreq.valid = head_valid && head.rd_en && gate;
    o_rreq.sb_id = head.sb_id;
    o_rreq.role  = head.role;
    o_rreq.word  = head.word;
  end

  assign pop         = head_valid && gate && (head.rd_en ? i_rgnt : 1'b1);
  assign o_gnt_valid = pop;
  assign o_gnt       = head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r      <= '0;
      dl_valid_r <= '0;
    end else begin
      if (pop && emitting) rem_r <= REM_W'(VRF_RD_LAT) + REM_W'(head.lc) - REM_W'(1);
      else if (rem_r != '0) rem_r <= rem_r - REM_W'(1);
      dl_valid_r <= {dl_valid_r[VRF_RD_LAT-2:0], pop};
    end
  end

  always_ff @(posedge i_clk) begin
    dl_r[0] <= head;
    for (int unsigned i = 1; i < VRF_RD_LAT; i++) dl_r[i] <= dl_r[i-1];
  end

  assign o_pre_valid = dl_valid_r[VRF_RD_LAT-2];
  assign o_pre = dl_r[VRF_RD_LAT-2];
  assign o_d0_valid = dl_valid_r[VRF_RD_LAT-1];
  assign o_d0 = dl_r[VRF_RD_LAT-1];
  assign o_empty = empty && (dl_valid_r == '0) && (rem_r == '0);

  logic unused;
  assign unused = ^{count, full};

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rgnt |-> o_rreq.valid)
  else $error("pip_perm_rdq: grant without a request");
  a_rreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rreq.valid && !i_rgnt |=> o_rreq.valid && $stable(
      o_rreq
  ))
  else $error("pip_perm_rdq: request changed or dropped before its grant");
  a_fin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop && head.wait_res |-> ((head.path == PATH_RED) ? i_red_ready : i_fred_ready))
  else $error("pip_perm_rdq: FIN granted without its result");
  a_token_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop && emitting |-> (REM_W'(VRF_RD_LAT) + REM_W'(head.lc)) > rem_r)
  else $error("pip_perm_rdq: token scheduled before an earlier one");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {head_valid, pop, dl_valid_r, rem_r}
  ))
  else $error("pip_perm_rdq: control unknown");
`endif

endmodule : pip_perm_rdq
