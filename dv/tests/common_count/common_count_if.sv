// Signals of one pip_popcount or pip_lzc instance, driven and sampled by common_popcount_test
// or common_lzc_test (zero is used by pip_lzc only).
interface common_count_if #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned CNT_W = 7
);
  logic [WIDTH-1:0] data;
  logic [CNT_W-1:0] count;
  logic             zero;
endinterface
