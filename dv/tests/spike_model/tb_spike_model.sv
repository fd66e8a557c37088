// tb_spike_model: compares the C++ reference model with Spike on one test program.
//
// The program's Spike trace (build/kernels/<configuration>/<program>.trace with its memory
// images, made by `make traces`) is replayed through the model by pip_model_vs_spike
// (dv/spike/model_vs_spike.cpp, over DPI-C), which compares every vector register write,
// scalar result, trimmed vl, vxsat, fflags, vector store and the final memory image.
// Plusarg: +program=<name>. No clock and no design: the bench only runs the comparison.
module tb_spike_model;

  import "DPI-C" function int pip_model_vs_spike(
    input string base,
    input int vlen,
    input int lanes,
    input int axi_bytes
  );

  initial begin : run
    string prog;
    string base;
    int mismatches;
    if (!$value$plusargs("program=%s", prog)) begin
      $display("TEST FAILED: no +program=<name> given");
      $fatal(1);
    end
    base = $sformatf("build/kernels/%s/%s", pip_cfg_pkg::CFG_NAME, prog);
    mismatches = pip_model_vs_spike(base, pip_cfg_pkg::VLEN, pip_cfg_pkg::NLANES,
                                    pip_cfg_pkg::AXI_DATA_W / 8);
    if (mismatches == 0) begin
      $display("TEST PASSED");
      $finish;
    end else if (mismatches < 0) begin
      $display("TEST FAILED: cannot read the trace %s (run make traces)", base);
      $fatal(1);
    end else begin
      $display("TEST FAILED: %0d mismatches between the model and Spike on %s", mismatches, base);
      $fatal(1);
    end
  end

endmodule
