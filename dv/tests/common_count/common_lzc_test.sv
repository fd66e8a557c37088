// Checks one pip_lzc instance: every input value when WIDTH <= 12, otherwise zero, every
// single bit, every single bit with random bits on the counted-away side, and random words.
// Expected: TRAILING = 0 counts zeros above the most significant one, TRAILING = 1 zeros
// below the least significant one; zero input gives o_zero = 1 and o_count = 0.
class common_lzc_test #(
    int unsigned WIDTH    = 64,
    bit          TRAILING = 1'b0
);
  localparam int unsigned CNT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned MAX_EXHAUSTIVE = (WIDTH <= 12) ? (1 << WIDTH) - 1 : 0;
  typedef logic [WIDTH-1:0] data_t;

  virtual common_count_if #(
      .WIDTH(WIDTH),
      .CNT_W(CNT_W)
  ) vif;
  string name;
  int unsigned errors;
  int unsigned n_cases;

  function new(
  string inst_name,
  virtual common_count_if #(
      .WIDTH(WIDTH),
      .CNT_W(CNT_W)
  ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  task check(data_t data);
    int unsigned zeros;
    bit          found;
    zeros = 0;
    found = 1'b0;
    for (int unsigned k = 0; k < WIDTH && !found; k++) begin
      if (data[TRAILING?k : WIDTH-1-k]) found = 1'b1;
      else zeros++;
    end
    if (!found) zeros = 0;
    vif.data = data;
    #1;
    n_cases++;
    if (vif.count !== CNT_W'(zeros) || vif.zero !== !found) begin
      errors++;
      if (errors <= 10) begin
        $display("%s: %h gives count %0d zero %b, expected %0d %b", name, data, vif.count,
                 vif.zero, zeros, !found);
      end
    end
  endtask

  task run(int unsigned vectors);
    data_t data;
    data_t noise;
    if (WIDTH <= 12) begin
      for (int unsigned v = 0; v <= MAX_EXHAUSTIVE; v++) check(data_t'(v));
    end else begin
      check('0);
      for (int unsigned i = 0; i < WIDTH; i++) begin
        check(data_t'(1) << i);
        for (int unsigned b = 0; b < WIDTH; b++) noise[b] = 1'($urandom_range(1));
        // Bits below the leading one (or above the trailing one) do not change the count
        data = TRAILING ? (data_t'(1) << i) | (noise & ~((data_t'(2) << i) - 1'b1)) :
                          (data_t'(1) << i) | (noise & ((data_t'(1) << i) - 1'b1));
        check(data);
      end
      for (int unsigned n = 0; n < vectors; n++) begin
        for (int unsigned b = 0; b < WIDTH; b++) data[b] = 1'($urandom_range(1));
        // Shift away a random number of bits so that all counts occur
        data = TRAILING ? data << $urandom_range(WIDTH - 1) : data >> $urandom_range(WIDTH - 1);
        check(data);
      end
    end
    $display("%s: %0d cases, %0d errors", name, n_cases, errors);
  endtask
endclass
