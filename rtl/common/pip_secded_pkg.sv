// pip_secded_pkg: parity-check matrix of the SECDED (72,64) Hsiao code shared by
// pip_secded_enc and pip_secded_dec.
// Codeword: bits [63:0] data, bits [71:64] check bits. Column of data bit i (bit r is row r):
//   i = 0..55: the 8-bit values of weight 3 in increasing numeric order (8'h07, 8'h0B, ...);
//   i = 56..63: 8'h1F rotated left by i-56 (8'h1F, 8'h3E, ..., 8'h8F).
// Check bit r has column 1 << r. Every row then covers 26 data bits and one check bit.
package pip_secded_pkg;

  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;
  localparam int unsigned SECDED_CODE_W = SECDED_DATA_W + SECDED_CHECK_W;

  typedef logic [SECDED_CHECK_W-1:0] secded_col_t;
  typedef secded_col_t [SECDED_DATA_W-1:0] secded_matrix_t;

  // Data-bit columns of the parity-check matrix, evaluated at elaboration.
  function automatic secded_matrix_t secded_columns();
    secded_matrix_t cols;
    int unsigned    n;
    secded_col_t    base;
    cols = '0;
    n    = 0;
    for (int unsigned v = 0; v < 256; v++) begin
      if ($countones(v[SECDED_CHECK_W-1:0]) == 3) begin
        cols[n] = v[SECDED_CHECK_W-1:0];
        n++;
      end
    end
    base = 8'h1F;
    for (int unsigned k = 0; k < 8; k++) begin
      cols[56+k] = base;
      base       = {base[SECDED_CHECK_W-2:0], base[SECDED_CHECK_W-1]};
    end
    return cols;
  endfunction

  localparam secded_matrix_t SECDED_H = secded_columns();

endpackage
