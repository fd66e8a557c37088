// fv_credit_cnt: formal harness of pip_credit_cnt (the test plan, "Formal"). The environment is
// the downstream resource: it holds the credits that are not available (CREDITS - o_count, the
// credits taken and not returned, by the proved conservation) and returns at most those, in any
// grouping and at any time; takes follow the counter's rule (only while o_avail). Takes,
// returns and the reset are otherwise free; the first cycle is a reset cycle. The proved
// properties are the assertions at the end of pip_credit_cnt.
module fv_credit_cnt #(
    parameter int unsigned CREDITS = 5,
    parameter int unsigned GIVE_W  = 2
) (
    // Clock and reset
    input logic              i_clk,
    input logic              i_rst_n,
    // Credit consumption and return
    input logic              i_take,
    input logic [GIVE_W-1:0] i_give
);

  localparam int unsigned CNT_W = $clog2(CREDITS + 1);
  localparam int unsigned HELD_W = ((CNT_W > GIVE_W) ? CNT_W : GIVE_W) + 1;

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

  logic             avail;
  logic [CNT_W-1:0] count;

  // The resource returns no more than it holds.
  always_comb begin
    assume (!i_take || avail);
    assume (HELD_W'(i_give) <= HELD_W'(CREDITS) - HELD_W'(count));
  end

  pip_credit_cnt #(
      .CREDITS(CREDITS),
      .GIVE_W (GIVE_W)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_take),
      .i_give (i_give),
      .o_avail(avail),
      .o_count(count)
  );

endmodule
