// tb_model_dpi: top of the reference model's DPI-C bench (no RTL instance).
//
// +test=smoke runs model_dpi_test (the DPI interface from SystemVerilog); +test=selftest and
// +test=fp_host run the model's C++ self-tests (dv/model/test) through DPI-C and report their
// failure counts. Each prints one final TEST PASSED / TEST FAILED line.
module tb_model_dpi;
  import "DPI-C" function int pip_model_selftest();
  import "DPI-C" function int pip_model_fp_selftest();

  initial begin
    string test;
    int fails;
    model_dpi_test t;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (test == "smoke") begin
      t = new();
      t.run();
    end else begin
      if (test == "selftest") fails = pip_model_selftest();
      else if (test == "fp_host") fails = pip_model_fp_selftest();
      else $fatal(1, "TEST FAILED: unknown +test=%s", test);
      if (fails == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $fatal(1, "TEST FAILED: %0d checks failed", fails);
      end
    end
  end
endmodule
