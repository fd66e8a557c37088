// tb_dec: unit bench of pip_dec against the reference model's decode and operand-shape
// function (doc/units/dec.rst, doc/units/model.rst). The test (dec_test, selected by +test=)
// drives one pip_dec instance through dec_if; dec_check compares every output record field by
// field and the two-cycle timing. Plusargs: +seed=<n>, +test=<opv|mem|random|kill>, +n=<n>.
module tb_dec;
  import pip_pkg::*;

  logic clk;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dec_if dif (.clk(clk));

  pip_dec u_dut (
      .i_clk       (clk),
      .i_rst_n     (dif.rst_n),
      .i_valid     (dif.valid),
      .i_tag       (dif.tag),
      .i_disp      (dif.disp),
      .i_kill_valid(dif.kill_valid),
      .i_kill_tag  (dif.kill_tag),
      .o_valid     (dif.o_valid),
      .o_tag       (dif.o_tag),
      .o_dec       (dif.o_dec)
  );

  // Reset history: the pipeline holds only instructions entered after reset.
  logic [1:0] run_r;
  always_ff @(posedge clk) begin
    if (!dif.rst_n) run_r <= 2'b00;
    else run_r <= {run_r[0], 1'b1};
  end

  // The output valid is never X after reset, and a record leaves exactly two cycles after
  // its instruction entered, with its tag (the kill can only remove records).
  a_valid_known :
  assert property (@(posedge clk) disable iff (!dif.rst_n) !$isunknown(dif.o_valid));
  a_latency :
  assert property (@(posedge clk) disable iff (!dif.rst_n || run_r != 2'b11) dif.o_valid |-> $past(
      dif.valid, 2
  ) && (dif.o_tag == $past(
      dif.tag, 2
  )));
  a_record_known :
  assert property (@(posedge clk) disable iff (!dif.rst_n) dif.o_valid |-> !$isunknown(
      {dif.o_tag, dif.o_dec.legal}
  ));

  initial begin
    dec_test t;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dec: %s, seed %0d", pip_cfg_pkg::CFG_NAME, seed);
    t = new(dif);
    t.run();
    // $finish does not end the process at once: the failure branch must be an else.
    if (t.chk.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the reference model", t.chk.errors);
    end
  end

endmodule
