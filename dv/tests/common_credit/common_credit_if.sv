// Signals of one pip_credit_cnt instance, driven and sampled by common_credit_test.
interface common_credit_if #(
    parameter int unsigned GIVE_W = 1,
    parameter int unsigned CNT_W  = 3
) (
    input logic clk
);
  logic              rst_n;
  logic              take;
  logic [GIVE_W-1:0] give;
  logic              avail;
  logic [ CNT_W-1:0] count;
endinterface
