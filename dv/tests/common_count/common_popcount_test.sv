// Checks one pip_popcount instance: every input value when WIDTH <= 12, otherwise zero, all
// ones, every single bit, every single zero and random words of random density. The
// expected count is the number of one bits, counted bit by bit.
class common_popcount_test #(
    int unsigned WIDTH = 64
);
  localparam int unsigned CNT_W = $clog2(WIDTH + 1);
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
    int unsigned ones;
    ones = 0;
    for (int unsigned i = 0; i < WIDTH; i++) ones += int'(data[i]);
    vif.data = data;
    #1;
    n_cases++;
    if (vif.count !== CNT_W'(ones)) begin
      errors++;
      if (errors <= 10)
        $display("%s: count of %h is %0d, expected %0d", name, data, vif.count, ones);
    end
  endtask

  task run(int unsigned vectors);
    data_t data;
    if (WIDTH <= 12) begin
      for (int unsigned v = 0; v <= MAX_EXHAUSTIVE; v++) check(data_t'(v));
    end else begin
      check('0);
      check('1);
      for (int unsigned i = 0; i < WIDTH; i++) begin
        check(data_t'(1) << i);
        check(~(data_t'(1) << i));
      end
      for (int unsigned n = 0; n < vectors; n++) begin
        int unsigned density;
        density = $urandom_range(100);
        for (int unsigned i = 0; i < WIDTH; i++) data[i] = ($urandom_range(99) < density);
        check(data);
      end
    end
    $display("%s: %0d cases, %0d errors", name, n_cases, errors);
  endtask
endclass
