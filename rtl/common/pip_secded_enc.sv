// pip_secded_enc: SECDED (72,64) Hsiao encoder.
// o_code[63:0] = i_data, o_code[71:64] = check bits: check bit r is the XOR of the data bits
//   whose parity-check column (pip_secded_pkg::SECDED_H) has bit r set (26 data bits per row).
// Latency: combinational (a 26-input XOR per check bit); the user registers around it.
// Zero data encodes to the all-zero codeword.
module pip_secded_enc
  import pip_secded_pkg::*;
(
    // Data in
    input  logic [SECDED_DATA_W-1:0] i_data,
    // Codeword out
    output logic [SECDED_CODE_W-1:0] o_code
);

  logic [SECDED_CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < SECDED_DATA_W; i++) begin
      check ^= SECDED_H[i] & {SECDED_CHECK_W{i_data[i]}};
    end
  end

  assign o_code = {check, i_data};

endmodule
