// pip_secded_dec: SECDED (72,64) Hsiao decoder and corrector.
// Syndrome: received check bits XOR the check bits recomputed from the received data
//   (parity-check matrix pip_secded_pkg::SECDED_H).
// Outcome: syndrome 0: no error. Syndrome equal to the column of data bit i: bit i is flipped in
//   o_data, o_single = 1. Syndrome of weight 1: a check bit is wrong, data is correct,
//   o_single = 1. Any other non-zero syndrome: o_double = 1 (uncorrectable), o_data is the
//   received data.
// Latency: combinational (27-input XOR per syndrome bit, then an 8-bit compare per data bit);
//   the VRF registers around it.
module pip_secded_dec
  import pip_secded_pkg::*;
(
    // Codeword in
    input  logic [ SECDED_CODE_W-1:0] i_code,
    // Corrected data and error report
    output logic [ SECDED_DATA_W-1:0] o_data,
    output logic [SECDED_CHECK_W-1:0] o_syndrome,
    output logic                      o_single,
    output logic                      o_double
);

  logic [ SECDED_DATA_W-1:0] data_rx;
  logic [SECDED_CHECK_W-1:0] check_rx;
  logic [SECDED_CHECK_W-1:0] check_re;
  logic [ SECDED_DATA_W-1:0] flip;
  logic                      check_err;
  logic                      syn_nonzero;

  assign data_rx  = i_code[SECDED_DATA_W-1:0];
  assign check_rx = i_code[SECDED_CODE_W-1:SECDED_DATA_W];

  // Check bits recomputed from the received data, as in pip_secded_enc.
  always_comb begin
    check_re = '0;
    for (int unsigned i = 0; i < SECDED_DATA_W; i++) begin
      check_re ^= SECDED_H[i] & {SECDED_CHECK_W{data_rx[i]}};
    end
  end

  assign o_syndrome = check_rx ^ check_re;

  // One compare per data bit; the columns are distinct, so at most one matches.
  for (genvar i = 0; i < SECDED_DATA_W; i++) begin : gen_match
    assign flip[i] = (o_syndrome == SECDED_H[i]);
  end

  // Weight one: non-zero with no second set bit.
  assign syn_nonzero = (o_syndrome != '0);
  assign check_err   = syn_nonzero && ((o_syndrome & (o_syndrome - 1'b1)) == '0);
  assign o_data      = data_rx ^ flip;
  assign o_single    = (flip != '0) || check_err;
  assign o_double    = syn_nonzero && !o_single;

`ifndef SYNTHESIS
  // Combinational cell without a clock: immediate assertion on the correction select.
  always_comb begin
    a_flip_onehot :
    assert ($onehot0(flip) || $isunknown(i_code))
    else $error("pip_secded_dec: more than one data bit selected for correction");
  end
`endif

endmodule
