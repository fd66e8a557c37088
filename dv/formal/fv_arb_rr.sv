// fv_arb_rr: formal harness of pip_arb_rr (the test plan, "Formal"). The requests, the accept
// and the reset are free inputs; the first cycle is a reset cycle. The proved properties are
// the assertions at the end of pip_arb_rr.
module fv_arb_rr #(
    parameter int unsigned N                 = 4,
    parameter bit          ADVANCE_ON_ACCEPT = 1'b0
) (
    // Clock and reset
    input logic         i_clk,
    input logic         i_rst_n,
    // Requests and accept, unconstrained
    input logic [N-1:0] i_req,
    input logic         i_accept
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

  pip_arb_rr #(
      .N                (N),
      .ADVANCE_ON_ACCEPT(ADVANCE_ON_ACCEPT)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_accept   (i_accept),
      .o_grant    (unused_grant),
      .o_grant_idx(unused_idx),
      .o_valid    (unused_valid)
  );

endmodule
