// Random legal traffic and cycle-exact checking of one pip_credit_cnt instance.
// A model of the downstream resource holds every taken credit for a random time (1 to
// CREDITS+8 cycles, several in flight) and returns finished credits, up to 2^GIVE_W-1 per
// cycle; in stall phases it returns none. Takes happen only while o_avail is high, so the
// traffic is always legal. The reference count
// follows the common-cells specification: reset to CREDITS, next = count - take + give,
// o_avail = (count != 0), both registered.
// Inputs change 1 time unit after the rising edge; outputs are compared at the falling edge.
class common_credit_test #(
    int unsigned CREDITS = 4,
    int unsigned GIVE_W  = 1
);
  localparam int unsigned CNT_W = $clog2(CREDITS + 1);
  localparam int unsigned GIVE_MAX = (1 << GIVE_W) - 1;

  virtual common_credit_if #(
      .GIVE_W(GIVE_W),
      .CNT_W (CNT_W)
  ) vif;
  string name;
  bit model_known;
  int unsigned count;
  int unsigned busy_q[$];  // remaining cycles of each credit held downstream
  int unsigned done;  // credits finished downstream, not yet returned
  int unsigned errors;
  int unsigned n_take;
  int unsigned n_give;
  int unsigned n_empty;
  int unsigned n_both;
  int unsigned n_reset;
  int unsigned take_pct;
  bit stall;

  function new(string inst_name,
               virtual common_credit_if #(
                   .GIVE_W(GIVE_W),
                   .CNT_W (CNT_W)
               ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  function void model_edge();
    int unsigned finished;
    if (!vif.rst_n) begin
      count       = CREDITS;
      model_known = 1'b1;
      busy_q.delete();
      done = 0;
      n_reset++;
      return;
    end
    if (!model_known) return;
    if (vif.take) begin
      busy_q.push_back($urandom_range(1, CREDITS + 8));
      n_take++;
    end
    if (vif.give != 0) n_give++;
    if (vif.take && vif.give != 0) n_both++;
    done -= int'(vif.give);
    count = count - int'(vif.take) + int'(vif.give);
    // Downstream progress: each held credit finishes after its time
    finished = 0;
    foreach (busy_q[i]) begin
      busy_q[i]--;
      if (busy_q[i] == 0) finished++;
    end
    busy_q = busy_q.find(x) with (x != 0);
    done += finished;
    if (count == 0) n_empty++;
  endfunction

  function void check_outputs();
    if (!model_known) return;
    if ($isunknown({vif.avail, vif.count})) begin
      fail("output is X after reset");
      return;
    end
    if (vif.count != CNT_W'(count)) fail($sformatf("o_count %0d, expected %0d", vif.count, count));
    if (vif.avail != (count != 0))
      fail($sformatf("o_avail %0b with %0d credits", vif.avail, count));
  endfunction

  task run(int unsigned cycles);
    int unsigned reset_at;
    int unsigned give;
    reset_at  = cycles / 2 + $urandom_range(cycles / 8);
    vif.rst_n = 1'b0;
    vif.take  = 1'b0;
    vif.give  = '0;
    take_pct  = 60;
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      @(posedge vif.clk);
      model_edge();
      #1;
      if (cyc % 101 == 0) begin
        take_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(20, 100);
        stall    = ($urandom_range(3) == 0);
      end
      vif.rst_n = !(cyc < 3 || (cyc >= reset_at && cyc < reset_at + 2));
      // Legal traffic only: take while a credit is available, give back finished credits
      vif.take  = model_known && vif.rst_n && count != 0 && $urandom_range(99) < take_pct;
      give      = stall ? 0 : (done < GIVE_MAX) ? done : GIVE_MAX;
      if (give > 0 && $urandom_range(3) == 0) give = $urandom_range(give);
      vif.give = vif.rst_n ? GIVE_W'(give) : '0;
      @(negedge vif.clk);
      check_outputs();
    end
    // With one credit a take and a give never meet in one cycle.
    if (n_take < cycles / 16 || n_give < cycles / 16 || n_empty == 0 ||
        (n_both == 0 && CREDITS > 1) || n_reset < 2) begin
      fail($sformatf(
           "traffic too thin: %0d takes, %0d gives, %0d empty, %0d both",
           n_take,
           n_give,
           n_empty,
           n_both
           ));
    end
    $display("%s: %0d takes, %0d cycles with a give, %0d cycles empty, %0d errors", name, n_take,
             n_give, n_empty, errors);
  endtask
endclass
