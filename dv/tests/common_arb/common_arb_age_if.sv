// Signals of one pip_arb_age instance, driven and sampled by common_arb_age_test.
interface common_arb_age_if #(
    parameter int unsigned N     = 4,
    parameter int unsigned AGE_W = 3,
    parameter int unsigned IDX_W = 2
) (
    input logic clk
);
  logic                        rst_n;
  logic [    N-1:0]            req;
  logic [    N-1:0][AGE_W-1:0] age;
  logic [    N-1:0]            grant;
  logic [IDX_W-1:0]            grant_idx;
  logic                        valid;
endinterface
