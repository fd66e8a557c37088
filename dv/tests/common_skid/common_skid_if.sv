// Signals of one pip_skid instance, driven and sampled by common_skid_test.
interface common_skid_if #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk
);
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
endinterface
