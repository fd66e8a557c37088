// pip_ctrl_elog: first-error log of the control block: holds the payload of the first event
// after reset or after the last re-arm.
// Latency: an event in cycle t (i_evt with i_data) is held from t+1 (o_valid, o_data) when
//   the log was empty in t or i_clr is high in t. i_clr (one-cycle pulse) empties the log at
//   the end of its cycle unless an event arrives in the same cycle, which is then logged.
//   o_data keeps the last logged payload while the log is empty (zero after reset).
module pip_ctrl_elog #(
    parameter int unsigned W = 8
) (
    // Clock and reset
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Event and payload
    input  logic         i_evt,
    input  logic [W-1:0] i_data,
    // Re-arm (ERR_CTRL register)
    input  logic         i_clr,
    // Log
    output logic         o_valid,
    output logic [W-1:0] o_data
);

  if (W < 1) begin : gen_width_check
    $error("pip_ctrl_elog: W must be at least 1");
  end

  logic         valid_r;
  logic [W-1:0] data_r;
  logic         capture;

  assign capture = i_evt && (!valid_r || i_clr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_evt) begin
      valid_r <= 1'b1;
    end else if (i_clr) begin
      valid_r <= 1'b0;
    end
  end

  // The log is read by software at any time, so its payload is reset to a defined value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
    end else if (capture) begin
      data_r <= i_data;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A held log changes only on a re-arm.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (valid_r && !i_clr) |=> (valid_r && $stable(
      data_r
  )));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_evt, i_clr}));
`endif

endmodule : pip_ctrl_elog
