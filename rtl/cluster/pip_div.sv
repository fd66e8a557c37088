// pip_div: iterative integer divide / remainder, FP divide and FP square root of one lane of
// the shared cluster (the divide unit specification).
// Function: MUL_DIV, MUL_DIVU, MUL_REM, MUL_REMU at SEW 8..64 (RISC-V "M" results for a
//   divide by zero and for signed overflow, no flag); MUL_FDIV, MUL_FRDIV, MUL_FSQRT on FP32
//   (sew 2) and FP64 (sew 3), correctly rounded in frm, with NV, DZ, OF, UF, NX.
// Structure: element sequencer (pip_div_seq), two unpack stages (pip_div_unpack), a radix-4
//   restoring digit recurrence (pip_div_rec), two result stages (pip_div_round). Elements run
//   one after another; the next one is prepared while the current one takes its last two
//   digits, and it enters the recurrence as the current one leaves for rounding.
// Latency: an element of d digits occupies the recurrence max(d + 1, 3) cycles. For a request
//   in cycle t, o_rsp_valid is high from cycle t + 7 + d_last plus the recurrence cycles of
//   the earlier elements; from cycle t + 4 when no element is active.
// Vector port: i_req taken whenever valid (none while o_busy); o_busy a flop from the cycle
//   after the request to the cycle after i_rsp_ack; o_rsp_valid/o_rsp held until i_rsp_ack.
// Scalar port (lane 0; other lanes tie i_sreq_valid to 0): valid/ready request with one
//   active element, valid/ready response. A scalar request waits only for the vector element
//   in progress and runs between two elements of a vector micro-op. Flags are kept apart.
// Reset clears control state; datapath registers load on clock gates (pip_icg) and have no reset.
module pip_div
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_div_pkg::*;
(
    // Clock and reset; scan shift opens the register clock gates (low when not connected)
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_scan_en = 1'b0,
    // Vector port (ARITH1 micro-op of this lane)
    input  pip_fu_req_t i_req,
    output logic        o_busy,
    output logic        o_rsp_valid,
    output pip_fu_rsp_t o_rsp,
    input  logic        i_rsp_ack,
    // Scalar port (host divide and square root, lane 0 only)
    input  logic        i_sreq_valid,
    output logic        o_sreq_ready,
    input  pip_fu_req_t i_sreq,
    output logic        o_srsp_valid,
    input  logic        i_srsp_ready,
    output pip_fu_rsp_t o_srsp
);

  // The element helpers and the datapath are written for 64-bit lane words of eight slots.
  if (LANE_W != DV_W || EL_SLOTS != 8) begin : gen_width_check
    $error("pip_div: the divider needs LANE_W = 64 and EL_SLOTS = 8");
  end

  logic                     admit_ok;
  logic                     elem_valid;
  pip_div_elem_t            elem;
  logic                     prep_busy;
  logic                     opd_valid;
  pip_div_opd_t             opd;
  logic                     opd_ready;
  logic                     rec_admit_ok;
  logic                     fin_valid;
  pip_div_fin_t             fin;
  logic          [DV_W-1:0] quo;
  logic          [DV_W-1:0] rem;
  logic                     res_valid;
  pip_div_res_t             res;

  // A new element enters the unpack stages only when they are empty and the recurrence
  // will be free when the element reaches it.
  assign admit_ok = !prep_busy && rec_admit_ok;

  pip_div_seq u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_req       (i_req),
      .o_busy      (o_busy),
      .o_rsp_valid (o_rsp_valid),
      .o_rsp       (o_rsp),
      .i_rsp_ack   (i_rsp_ack),
      .i_sreq_valid(i_sreq_valid),
      .o_sreq_ready(o_sreq_ready),
      .i_sreq      (i_sreq),
      .o_srsp_valid(o_srsp_valid),
      .i_srsp_ready(i_srsp_ready),
      .o_srsp      (o_srsp),
      .i_admit_ok  (admit_ok),
      .o_elem_valid(elem_valid),
      .o_elem      (elem),
      .i_res_valid (res_valid),
      .i_res       (res)
  );

  pip_div_unpack u_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_elem_valid(elem_valid),
      .i_elem      (elem),
      .o_busy      (prep_busy),
      .o_opd_valid (opd_valid),
      .o_opd       (opd),
      .i_opd_ready (opd_ready)
  );

  pip_div_rec u_rec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_opd_valid(opd_valid),
      .i_opd      (opd),
      .o_opd_ready(opd_ready),
      .o_admit_ok (rec_admit_ok),
      .o_fin_valid(fin_valid),
      .o_fin      (fin),
      .o_quo      (quo),
      .o_rem      (rem)
  );

  pip_div_round u_round (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_fin_valid(fin_valid),
      .i_fin      (fin),
      .i_quo      (quo),
      .i_rem      (rem),
      .o_res_valid(res_valid),
      .o_res      (res)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_req_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_req.valid |-> !o_busy)
  else $error("pip_div: vector request while busy");
  a_rsp_valid_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (o_rsp.valid == o_rsp_valid) && (o_srsp.valid == o_srsp_valid))
  else $error("pip_div: response valid field differs from the valid output");
  a_busy_covers_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) o_rsp_valid |-> o_busy)
  else $error("pip_div: vector response held while not busy");
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {o_busy, o_rsp_valid, o_sreq_ready, o_srsp_valid}
  ))
  else $error("pip_div: control output unknown");
`endif

endmodule
