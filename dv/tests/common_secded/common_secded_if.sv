// Signals of one pip_secded_enc and one pip_secded_dec, driven and sampled by
// common_secded_test. The decoder input is driven by the test, not by the encoder, so that
// errors can be injected.
interface common_secded_if;
  logic [63:0] enc_data;
  logic [71:0] enc_code;
  logic [71:0] dec_code;
  logic [63:0] dec_data;
  logic [ 7:0] dec_syndrome;
  logic        dec_single;
  logic        dec_double;
endinterface
