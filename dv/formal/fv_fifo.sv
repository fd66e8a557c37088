// fv_fifo: formal harness of pip_fifo (the test plan, "Formal"). Push, pop, flush, data and the
// reset are free inputs; the first cycle is a reset cycle. The proved properties are the
// assertions at the end of pip_fifo.
module fv_fifo #(
    parameter int unsigned DEPTH        = 3,
    parameter int unsigned WIDTH        = 4,
    parameter bit          FALL_THROUGH = 1'b0
) (
    // Clock and reset
    input logic             i_clk,
    input logic             i_rst_n,
    // Unconstrained environment
    input logic             i_flush,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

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

  logic             unused_push_ready;
  logic             unused_pop_valid;
  logic [WIDTH-1:0] unused_pop_data;
  logic [CNT_W-1:0] unused_count;
  logic             unused_full;
  logic             unused_empty;

  pip_fifo #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_push_valid),
      .o_push_ready(unused_push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (unused_pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (unused_pop_data),
      .o_count     (unused_count),
      .o_full      (unused_full),
      .o_empty     (unused_empty)
  );

endmodule
