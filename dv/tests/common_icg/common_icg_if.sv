// Signals of one pip_icg instance, driven and sampled by common_icg_test.
interface common_icg_if (
    input logic clk
);
  logic en;
  logic test_en;
  logic gclk;
endinterface
