// Signals of one pip_fifo instance, driven and sampled by common_fifo_test.
interface common_fifo_if #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CNT_W = 2
) (
    input logic clk
);
  logic             rst_n;
  logic             flush;
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;
  logic             full;
  logic             empty;
endinterface
