// secded_model: independent SECDED (72,64) code from the parity-check matrix of the
// common-cells specification (doc/units/common.rst, "SECDED (72,64)"): data columns are the
// 56 weight-3 bytes in increasing order, then 8'h1F rotated left by 0..7; check bit r has
// column 1 << r; code[63:0] is data, code[71:64] the check bits. Shared by the VRF and
// writeback benches.
class secded_model;
  logic [7:0] col[72];

  function new();
    int unsigned n;
    n = 0;
    for (int unsigned v = 0; v < 256; v++) begin
      if ($countones(v) == 3) begin
        col[n] = 8'(v);
        n++;
      end
    end
    for (int unsigned k = 0; k < 8; k++) col[56+k] = 8'((16'h1F1F << k) >> 8);
    for (int unsigned r = 0; r < 8; r++) col[64+r] = 8'(1 << r);
  endfunction

  function logic [71:0] encode(logic [63:0] data);
    logic [7:0] c;
    c = '0;
    for (int unsigned i = 0; i < 64; i++) if (data[i]) c ^= col[i];
    return {c, data};
  endfunction

  function logic [7:0] syndrome(logic [71:0] code);
    logic [7:0] s;
    s = '0;
    for (int unsigned i = 0; i < 72; i++) if (code[i]) s ^= col[i];
    return s;
  endfunction

  // Decode: corrected data, single (corrected) or double (uncorrectable) error.
  function void decode(input logic [71:0] code, output logic [63:0] data, output bit single,
                       output bit dbl, output logic [7:0] syn);
    syn    = syndrome(code);
    data   = code[63:0];
    single = 1'b0;
    dbl    = 1'b0;
    if (syn != 0) begin
      dbl = 1'b1;
      for (int unsigned i = 0; i < 72; i++) begin
        if (col[i] == syn) begin
          single = 1'b1;
          dbl    = 1'b0;
          if (i < 64) data[i] = ~data[i];
        end
      end
    end
  endfunction
endclass
