// fv_skid: formal harness of pip_skid (the test plan, "Formal"). Both handshakes, the data and
// the reset are free inputs; the first cycle is a reset cycle. The proved properties are the
// assertions at the end of pip_skid.
module fv_skid #(
    parameter int unsigned WIDTH = 4
) (
    // Clock and reset
    input logic             i_clk,
    input logic             i_rst_n,
    // Unconstrained environment
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  // Formal-only initial value: the solver starts in a reset cycle.
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  logic             unused_ready;
  logic             unused_valid;
  logic [WIDTH-1:0] unused_data;

  pip_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(unused_ready),
      .i_data (i_data),
      .o_valid(unused_valid),
      .i_ready(i_ready),
      .o_data (unused_data)
  );

endmodule
