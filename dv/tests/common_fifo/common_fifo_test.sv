// Random traffic and cycle-exact checking of one pip_fifo instance.
// The reference model is a queue of stored entries updated at every rising edge from the
// inputs of the cycle before it, following the pip_fifo behaviour in the common-cells
// specification: registered count/full/empty, push ready = !full, pop side from storage
// (FALL_THROUGH = 0) or bypassed from the push side while empty (FALL_THROUGH = 1), flush
// and reset empty the queue and discard a push of that cycle.
// Inputs change 1 time unit after the rising edge; outputs are compared at the falling edge.
class common_fifo_test #(
    int unsigned WIDTH = 8,
    int unsigned DEPTH = 2,
    bit          FT    = 1'b0
);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  typedef logic [WIDTH-1:0] data_t;

  virtual common_fifo_if #(
      .WIDTH(WIDTH),
      .CNT_W(CNT_W)
  ) vif;
  string name;
  data_t model_q[$];
  bit model_known;  // the model is valid from the first reset edge on
  int unsigned errors;
  // Coverage of the traffic, checked at the end so that the test cannot pass idle
  int unsigned n_push;
  int unsigned n_pop;
  int unsigned n_full;
  int unsigned n_bypass;
  int unsigned n_push_pop;
  int unsigned n_flush;
  int unsigned n_reset;
  // Traffic shape of the current phase, in percent per cycle
  int unsigned push_pct;
  int unsigned pop_pct;

  function new(
  string inst_name,
  virtual common_fifo_if #(
      .WIDTH(WIDTH),
      .CNT_W(CNT_W)
  ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Model update at a rising edge, from the inputs applied during the cycle before it.
  function void model_edge();
    bit push_fire;
    bit pop_fire;
    bit bypass;
    if (!vif.rst_n || vif.flush) begin
      if (model_known && model_q.size() > 0 && vif.pop_valid && vif.pop_ready) n_pop++;
      model_q.delete();
      model_known = 1'b1;
      if (!vif.rst_n) n_reset++;
      else n_flush++;
      return;
    end
    if (!model_known) return;
    push_fire = vif.push_valid && (model_q.size() < DEPTH);
    bypass    = FT && (model_q.size() == 0);
    pop_fire  = vif.pop_ready && (model_q.size() > 0 || (bypass && vif.push_valid));
    if (push_fire) n_push++;
    if (pop_fire) n_pop++;
    if (push_fire && pop_fire) n_push_pop++;
    if (bypass && push_fire && pop_fire) begin
      n_bypass++;
      return;
    end
    if (pop_fire) void'(model_q.pop_front());
    if (push_fire) model_q.push_back(vif.push_data);
    if (model_q.size() == DEPTH) n_full++;
  endfunction

  // Outputs expected in the current cycle, with the inputs already applied.
  function void check_outputs();
    int unsigned n;
    bit          exp_valid;
    data_t       exp_data;
    if (!model_known) return;
    n = model_q.size();
    if ($isunknown({vif.push_ready, vif.pop_valid, vif.count, vif.full, vif.empty})) begin
      fail("control output is X after reset");
      return;
    end
    if (vif.count != CNT_W'(n)) fail($sformatf("o_count %0d, expected %0d", vif.count, n));
    if (vif.full != (n == DEPTH)) fail($sformatf("o_full %0b with %0d entries", vif.full, n));
    if (vif.empty != (n == 0)) fail($sformatf("o_empty %0b with %0d entries", vif.empty, n));
    if (vif.push_ready != (n < DEPTH)) begin
      fail($sformatf("o_push_ready %0b with %0d entries", vif.push_ready, n));
    end
    exp_valid = (n > 0) || (FT && vif.push_valid);
    exp_data  = (n > 0) ? model_q[0] : vif.push_data;
    if (vif.pop_valid != exp_valid) begin
      fail($sformatf("o_pop_valid %0b, expected %0b (%0d entries)", vif.pop_valid, exp_valid, n));
    end else if (exp_valid && vif.pop_data !== exp_data) begin
      fail($sformatf("o_pop_data %h, expected %h", vif.pop_data, exp_data));
    end
  endfunction

  // New inputs for the cycle. A refused push is usually offered again with the same data,
  // sometimes withdrawn (allowed: the FIFO does not require a held valid).
  function void drive(bit rst_n, bit refused);
    vif.rst_n     = rst_n;
    vif.flush     = chance(1);
    vif.pop_ready = chance(pop_pct);
    if (!(refused && chance(90))) begin
      vif.push_valid = chance(push_pct);
      vif.push_data  = data_t'({$urandom(), $urandom(), $urandom()});
    end
  endfunction

  task run(int unsigned cycles);
    int unsigned reset_at;
    bit          refused;
    reset_at       = cycles / 2 + $urandom_range(cycles / 8);
    vif.rst_n      = 1'b0;
    vif.flush      = 1'b0;
    vif.push_valid = 1'b0;
    vif.pop_ready  = 1'b0;
    vif.push_data  = '0;
    push_pct       = 50;
    pop_pct        = 50;
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      @(posedge vif.clk);
      refused = vif.push_valid && !vif.push_ready && vif.rst_n && !vif.flush;
      model_edge();
      #1;
      if (cyc % 97 == 0) begin
        // A new traffic phase: full rate, fill, drain, or random rates
        case ($urandom_range(
            4
        ))
          0: begin
            push_pct = 100;
            pop_pct  = 100;
          end
          1: begin
            push_pct = 90;
            pop_pct  = 20;
          end
          2: begin
            push_pct = 20;
            pop_pct  = 90;
          end
          default: begin
            push_pct = $urandom_range(100);
            pop_pct  = $urandom_range(100);
          end
        endcase
      end
      drive(!(cyc < 3 || (cyc >= reset_at && cyc < reset_at + 2)), refused);
      @(negedge vif.clk);
      check_outputs();
    end
    // With DEPTH = 1 and a registered output a push and a pop never meet in one cycle.
    if (n_push < cycles / 8 || n_pop < cycles / 8 || n_full == 0 || n_reset < 2 ||
        (n_push_pop == 0 && (DEPTH > 1 || FT)) || (FT && n_bypass == 0) || n_flush == 0) begin
      fail($sformatf(
           "traffic too thin: %0d pushes %0d pops %0d full %0d both %0d bypass",
           n_push,
           n_pop,
           n_full,
           n_push_pop,
           n_bypass
           ));
    end
    $display("%s: %0d pushes, %0d pops, %0d cycles full, %0d bypasses, %0d flushes, %0d errors",
             name, n_push, n_pop, n_full, n_bypass, n_flush, errors);
  endtask
endclass
