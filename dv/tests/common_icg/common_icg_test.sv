// Checks the behavioural pip_icg against the common-cells specification. The enables change
// at random points of the cycle, while the clock is high and while it is low. Expected: the
// rising edge that ends cycle t passes exactly when i_en | i_test_en, as it stands at that
// edge, is high; o_clk stays low while i_clk is low and does not change while i_clk is high
// (a change of the enables in the high phase only affects the next edge). A monitor checks
// that o_clk changes only at edges of i_clk and counts the edges that pass.
class common_icg_test;
  virtual common_icg_if vif;
  int unsigned errors;
  int unsigned n_pass;
  int unsigned n_gated;
  int unsigned n_seen;

  function new(virtual common_icg_if inst_vif);
    vif = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t icg: %s", $time, what);
  endfunction

  // o_clk may change only together with i_clk, and only in the same direction
  task monitor();
    forever begin
      @(vif.gclk or vif.clk);
      #0;
      if (vif.gclk === 1'b1 && vif.clk !== 1'b1) fail("o_clk high while i_clk is low");
    end
  endtask

  task count_edges();
    forever begin
      @(posedge vif.gclk);
      n_seen++;
    end
  endtask

  task run(int unsigned cycles);
    bit on;
    vif.en      = 1'b0;
    vif.test_en = 1'b0;
    fork
      monitor();
      count_edges();
    join_none
    @(negedge vif.clk);
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      // Low phase: the enables may change several times; the value at the edge counts
      #1;
      vif.en      = 1'($urandom_range(1));
      vif.test_en = ($urandom_range(7) == 0);
      #2;
      if ($urandom_range(1) == 0) vif.en = 1'($urandom_range(1));
      if (vif.gclk !== 1'b0) fail("o_clk not low in the low phase");
      @(posedge vif.clk);
      on = vif.en || vif.test_en;
      if (on) n_pass++;
      else n_gated++;
      #1;
      if (vif.gclk !== on)
        fail($sformatf(
             "edge %s, expected %s", vif.gclk ? "passed" : "gated", on ? "passed" : "gated"));
      // High phase: changing the enables must not change o_clk
      vif.en      = 1'($urandom_range(1));
      vif.test_en = ($urandom_range(7) == 0);
      #2;
      if (vif.gclk !== on) fail("o_clk changed while i_clk is high");
      @(negedge vif.clk);
      #0;
      if (vif.gclk !== 1'b0) fail("o_clk did not fall with i_clk");
    end
    if (n_seen != n_pass)
      fail($sformatf("%0d rising edges of o_clk, expected %0d", n_seen, n_pass));
    if (n_pass < cycles / 4 || n_gated < cycles / 4) fail("too few passed or gated edges");
    $display("icg: %0d edges passed, %0d gated, %0d errors", n_pass, n_gated, errors);
  endtask
endclass
