// Unit test of pip_fifo against the common-cells specification. Eight instances cover
// DEPTH 1, 2, 3, 5 and 16, registered and fall-through output, and an entry type given by
// the T parameter. Each instance gets its own random traffic with backpressure, flushes and
// a reset in the middle, checked cycle by cycle against a queue model (common_fifo_test).
// Plusargs: +seed=<n>, +cycles=<n> (default 4000).
module tb_common_fifo;

  typedef struct packed {
    logic [3:0] tag;
    logic [6:0] value;
  } entry_t;

  logic        clk;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  common_fifo_if #(
      .WIDTH(8),
      .CNT_W(1)
  ) if_d1 (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(8),
      .CNT_W(1)
  ) if_d1_ft (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(8),
      .CNT_W(2)
  ) if_d2 (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(8),
      .CNT_W(2)
  ) if_d2_ft (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(11),
      .CNT_W(2)
  ) if_d3_t (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(16),
      .CNT_W(3)
  ) if_d5_ft (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(64),
      .CNT_W(3)
  ) if_d5 (
      .clk(clk)
  );
  common_fifo_if #(
      .WIDTH(32),
      .CNT_W(5)
  ) if_d16 (
      .clk(clk)
  );

  `define COMMON_FIFO_DUT(NAME, D, W, F, IF) \
    pip_fifo #( \
        .DEPTH       (D), \
        .WIDTH       (W), \
        .FALL_THROUGH(F) \
    ) NAME ( \
        .i_clk       (clk), \
        .i_rst_n     (IF.rst_n), \
        .i_flush     (IF.flush), \
        .i_push_valid(IF.push_valid), \
        .o_push_ready(IF.push_ready), \
        .i_push_data (IF.push_data), \
        .o_pop_valid (IF.pop_valid), \
        .i_pop_ready (IF.pop_ready), \
        .o_pop_data  (IF.pop_data), \
        .o_count     (IF.count), \
        .o_full      (IF.full), \
        .o_empty     (IF.empty) \
    );

  `COMMON_FIFO_DUT(u_d1, 1, 8, 1'b0, if_d1)
  `COMMON_FIFO_DUT(u_d1_ft, 1, 8, 1'b1, if_d1_ft)
  `COMMON_FIFO_DUT(u_d2, 2, 8, 1'b0, if_d2)
  `COMMON_FIFO_DUT(u_d2_ft, 2, 8, 1'b1, if_d2_ft)
  `COMMON_FIFO_DUT(u_d5_ft, 5, 16, 1'b1, if_d5_ft)
  `COMMON_FIFO_DUT(u_d5, 5, 64, 1'b0, if_d5)
  `COMMON_FIFO_DUT(u_d16, 16, 32, 1'b0, if_d16)
  `undef COMMON_FIFO_DUT

  // Entry type given by T (WIDTH unused)
  entry_t d3_push_data;
  entry_t d3_pop_data;
  assign d3_push_data    = if_d3_t.push_data;
  assign if_d3_t.pop_data = d3_pop_data;
  pip_fifo #(
      .DEPTH(3),
      .T    (entry_t)
  ) u_d3_t (
      .i_clk       (clk),
      .i_rst_n     (if_d3_t.rst_n),
      .i_flush     (if_d3_t.flush),
      .i_push_valid(if_d3_t.push_valid),
      .o_push_ready(if_d3_t.push_ready),
      .i_push_data (d3_push_data),
      .o_pop_valid (if_d3_t.pop_valid),
      .i_pop_ready (if_d3_t.pop_ready),
      .o_pop_data  (d3_pop_data),
      .o_count     (if_d3_t.count),
      .o_full      (if_d3_t.full),
      .o_empty     (if_d3_t.empty)
  );

  initial begin
    common_fifo_test #(8, 1, 1'b0)   t_d1;
    common_fifo_test #(8, 1, 1'b1)   t_d1_ft;
    common_fifo_test #(8, 2, 1'b0)   t_d2;
    common_fifo_test #(8, 2, 1'b1)   t_d2_ft;
    common_fifo_test #(11, 3, 1'b0)  t_d3_t;
    common_fifo_test #(16, 5, 1'b1)  t_d5_ft;
    common_fifo_test #(64, 5, 1'b0)  t_d5;
    common_fifo_test #(32, 16, 1'b0) t_d16;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    void'($urandom(seed));
    $display("tb_common_fifo: seed %0d, %0d cycles", seed, cycles);
    t_d1    = new("depth1", if_d1);
    t_d1_ft = new("depth1_ft", if_d1_ft);
    t_d2    = new("depth2", if_d2);
    t_d2_ft = new("depth2_ft", if_d2_ft);
    t_d3_t  = new("depth3_type", if_d3_t);
    t_d5_ft = new("depth5_ft", if_d5_ft);
    t_d5    = new("depth5", if_d5);
    t_d16   = new("depth16", if_d16);
    fork
      t_d1.run(cycles);
      t_d1_ft.run(cycles);
      t_d2.run(cycles);
      t_d2_ft.run(cycles);
      t_d3_t.run(cycles);
      t_d5_ft.run(cycles);
      t_d5.run(cycles);
      t_d16.run(cycles);
    join
    errors = t_d1.errors + t_d1_ft.errors + t_d2.errors + t_d2_ft.errors + t_d3_t.errors +
        t_d5_ft.errors + t_d5.errors + t_d16.errors;
    // $finish does not end the process at once: the failure branch must be an else.
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches against the queue model", errors);
    end
  end

endmodule
