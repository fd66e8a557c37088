// fv_arb_age: formal harness of pip_arb_age (the test plan, "Formal"). Requests, ages and the
// reset are free inputs; the first cycle is a reset cycle. The proved properties are the
// assertions at the end of pip_arb_age.
module fv_arb_age #(
    parameter int unsigned N     = 5,
    parameter int unsigned AGE_W = 3
) (
    // Clock and reset
    input logic                    i_clk,
    input logic                    i_rst_n,
    // Requests with age ranks, unconstrained
    input logic [N-1:0]            i_req,
    input logic [N-1:0][AGE_W-1:0] i_age
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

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

  logic [    N-1:0] unused_grant;
  logic [IDX_W-1:0] unused_idx;
  logic             unused_valid;

  pip_arb_age #(
      .N    (N),
      .AGE_W(AGE_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_age      (i_age),
      .o_grant    (unused_grant),
      .o_grant_idx(unused_idx),
      .o_valid    (unused_valid)
  );

endmodule
