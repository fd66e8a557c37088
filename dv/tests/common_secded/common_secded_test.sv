// Checks pip_secded_enc and pip_secded_dec against an independent SECDED (72,64) model built
// from the parity-check matrix of the common-cells specification: data columns are the 56
// weight-3 bytes in increasing order, then 8'h1F rotated left by 0..7; check bit r has column
// 1 << r; code[63:0] is data, code[71:64] the check bits.
// Encoder: zero, every single data bit, random words. Decoder: clean words; every single-bit
// error at each of the 72 positions; every pair of positions; every one of the 256 syndromes
// (set through the check bits); random 3- to 8-bit errors. Each case is compared with the
// model's decode (corrected data, syndrome, single, double).
class common_secded_test;
  typedef logic [7:0] col_t;

  virtual common_secded_if vif;
  col_t col[72];  // column of code bit i
  int unsigned errors;
  int unsigned n_cases;
  int unsigned n_single;
  int unsigned n_double;

  function new(virtual common_secded_if inst_vif);
    int unsigned n;
    vif = inst_vif;
    n   = 0;
    for (int unsigned v = 0; v < 256; v++) begin
      if ($countones(v) == 3) begin
        col[n] = col_t'(v);
        n++;
      end
    end
    for (int unsigned k = 0; k < 8; k++) col[56+k] = col_t'((16'h1F1F << k) >> 8);
    for (int unsigned r = 0; r < 8; r++) col[64+r] = col_t'(1 << r);
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t secded: %s", $time, what);
  endfunction

  // Properties the specification states for its matrix; a failure here is a model error.
  function void check_matrix();
    int unsigned row_weight[8];
    if (n_cases != 0) return;
    if (col[0] != 8'h07 || col[1] != 8'h0B || col[55] != 8'hE0 || col[59] != 8'hF8 ||
        col[63] != 8'h8F) begin
      fail("model matrix does not match the listed columns");
    end
    for (int unsigned i = 0; i < 72; i++) begin
      if ($countones(col[i]) % 2 == 0) fail($sformatf("model column %0d has even weight", i));
      for (int unsigned j = 0; j < i; j++) begin
        if (col[i] == col[j]) fail($sformatf("model columns %0d and %0d are equal", i, j));
      end
      for (int unsigned r = 0; r < 8; r++) row_weight[r] += col[i][r];
    end
    foreach (row_weight[r]) begin
      if (row_weight[r] != 27) fail($sformatf("model row %0d has %0d ones", r, row_weight[r]));
    end
  endfunction

  function logic [71:0] encode(logic [63:0] data);
    col_t c;
    c = '0;
    for (int unsigned i = 0; i < 64; i++) if (data[i]) c ^= col[i];
    return {c, data};
  endfunction

  function col_t syndrome(logic [71:0] code);
    col_t s;
    s = '0;
    for (int unsigned i = 0; i < 72; i++) if (code[i]) s ^= col[i];
    return s;
  endfunction

  task check_encode(logic [63:0] data);
    vif.enc_data = data;
    #1;
    n_cases++;
    if (vif.enc_code !== encode(data)) begin
      fail($sformatf("encode %h: %h, expected %h", data, vif.enc_code, encode(data)));
    end
  endtask

  task check_decode(logic [71:0] code);
    col_t        s;
    logic [63:0] exp_data;
    bit          exp_single;
    bit          exp_double;
    s          = syndrome(code);
    exp_data   = code[63:0];
    exp_single = 1'b0;
    exp_double = 1'b0;
    if (s != 0) begin
      exp_double = 1'b1;
      for (int unsigned i = 0; i < 72; i++) begin
        if (col[i] == s) begin
          exp_single = 1'b1;
          exp_double = 1'b0;
          if (i < 64) exp_data[i] = ~exp_data[i];
        end
      end
    end
    vif.dec_code = code;
    #1;
    n_cases++;
    n_single += exp_single;
    n_double += exp_double;
    if (vif.dec_data !== exp_data || vif.dec_syndrome !== s || vif.dec_single !== exp_single ||
        vif.dec_double !== exp_double) begin
      fail($sformatf(
           "decode %h: data %h syndrome %h single %b double %b, expected %h %h %b %b",
           code,
           vif.dec_data,
           vif.dec_syndrome,
           vif.dec_single,
           vif.dec_double,
           exp_data,
           s,
           exp_single,
           exp_double
           ));
    end
  endtask

  function logic [63:0] random_data();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  task run(int unsigned words);
    logic [71:0] code;
    logic [63:0] data;
    check_matrix();
    // Encoder
    check_encode('0);
    for (int unsigned i = 0; i < 64; i++) check_encode(64'(1) << i);
    for (int unsigned n = 0; n < words; n++) check_encode(random_data());
    // Decoder: clean words and every single-bit error
    for (int unsigned n = 0; n < words; n++) begin
      code = encode(random_data());
      check_decode(code);
      for (int unsigned i = 0; i < 72; i++) check_decode(code ^ (72'(1) << i));
    end
    // Every pair of positions, on a few words
    for (int unsigned n = 0; n < 3; n++) begin
      code = encode(random_data());
      for (int unsigned i = 0; i < 72; i++) begin
        for (int unsigned j = i + 1; j < 72; j++) begin
          check_decode(code ^ (72'(1) << i) ^ (72'(1) << j));
        end
      end
    end
    // Every syndrome, through the check bits
    for (int unsigned s = 0; s < 256; s++) begin
      data = random_data();
      check_decode(encode(data) ^ {8'(s), 64'h0});
    end
    // Random heavier errors
    for (int unsigned n = 0; n < words; n++) begin
      code = encode(random_data());
      for (int unsigned k = $urandom_range(3, 8); k > 0; k--) begin
        code ^= 72'(1) << $urandom_range(71);
      end
      check_decode(code);
    end
    $display("secded: %0d cases, %0d single, %0d double, %0d errors", n_cases, n_single, n_double,
             errors);
  endtask
endclass
