// Unit test of pip_secded_enc and pip_secded_dec against the common-cells specification,
// with an independent model of the (72,64) code (common_secded_test).
// Plusargs: +seed=<n>, +words=<n> (default 300: random words per section).
module tb_common_secded;

  int unsigned seed;
  int unsigned words;

  common_secded_if if_secded ();

  pip_secded_enc u_enc (
      .i_data(if_secded.enc_data),
      .o_code(if_secded.enc_code)
  );

  pip_secded_dec u_dec (
      .i_code    (if_secded.dec_code),
      .o_data    (if_secded.dec_data),
      .o_syndrome(if_secded.dec_syndrome),
      .o_single  (if_secded.dec_single),
      .o_double  (if_secded.dec_double)
  );

  initial begin
    common_secded_test t_secded;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 300;
    void'($urandom(seed));
    $display("tb_common_secded: seed %0d, %0d words", seed, words);
    t_secded = new(if_secded);
    t_secded.run(words);
    // $finish does not end the process at once: the failure branch must be an else.
    if (t_secded.errors == 0 && t_secded.n_single > 0 && t_secded.n_double > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the SECDED model", t_secded.errors);
    end
  end

endmodule
