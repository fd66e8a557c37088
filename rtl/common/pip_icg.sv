// pip_icg: integrated clock gate. o_clk follows i_clk while enabled and stays low otherwise.
// Enable: i_en | i_test_en, sampled by a latch that is transparent while i_clk is low, so an
//   enable that changes in cycle t (after the rising edge) decides the rising edge that ends
//   cycle t, and o_clk cannot glitch while i_clk is high.
// i_test_en (scan) forces the clock on.
// PIP_ASAP7_CELLS defined (synthesis): the ASAP7 cell ICGx1_ASAP7_75t_R (latch_posedge_precontrol,
//   ENA = i_en, SE = i_test_en) is instantiated. Otherwise the behavioural latch below is used;
//   it is the one intended latch of the design, and the elaboration check excludes pip_icg.
// No reset: the latch follows the enable every low phase of the clock.
module pip_icg (
    // Clock in
    input  logic i_clk,
    // Enables
    input  logic i_en,
    input  logic i_test_en,
    // Gated clock
    output logic o_clk
);

`ifdef PIP_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );
`else
  logic en_latch;

  // Transparent while the clock is low: the enable is captured before the rising edge.
  always_latch begin
    if (!i_clk) begin
      en_latch = i_en || i_test_en;
    end
  end

  assign o_clk = i_clk && en_latch;
`endif

endmodule
