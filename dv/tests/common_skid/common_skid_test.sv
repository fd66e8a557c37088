// Random traffic and cycle-exact checking of one pip_skid instance.
// The reference model holds the output register and the skid register as the common-cells
// specification describes them: o_ready is high exactly when the skid register is empty; an
// entry that arrives while the output is held goes to the skid register; an output that is
// taken or empty loads the skid entry first, else the entry of this cycle's handshake.
// The producer holds valid and data until accepted, as a valid/ready source must.
// Inputs change 1 time unit after the rising edge; outputs are compared at the falling edge.
class common_skid_test #(
    int unsigned WIDTH = 8
);
  typedef logic [WIDTH-1:0] data_t;

  virtual common_skid_if #(.WIDTH(WIDTH)) vif;
  string name;
  bit model_known;
  bit out_full;
  bit skid_full;
  data_t out_q;
  data_t skid_q;
  data_t sent_q[$];  // entries accepted, in order, for the order and loss check
  int unsigned errors;
  int unsigned n_in;
  int unsigned n_out;
  int unsigned n_skid;
  int unsigned n_reset;
  int unsigned in_pct;
  int unsigned out_pct;

  function new(string inst_name, virtual common_skid_if #(.WIDTH(WIDTH)) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  function void model_edge();
    bit in_fire;
    bit out_fire;
    if (!vif.rst_n) begin
      out_full    = 1'b0;
      skid_full   = 1'b0;
      model_known = 1'b1;
      sent_q.delete();
      n_reset++;
      return;
    end
    if (!model_known) return;
    in_fire  = vif.in_valid && !skid_full;
    out_fire = out_full && vif.out_ready;
    if (in_fire) begin
      sent_q.push_back(vif.in_data);
      n_in++;
    end
    if (out_fire) begin
      if (sent_q.size() == 0 || sent_q[0] !== out_q) fail("entry delivered out of order");
      else void'(sent_q.pop_front());
      n_out++;
    end
    if (out_full && !vif.out_ready) begin
      if (in_fire) begin
        skid_q    = vif.in_data;
        skid_full = 1'b1;
        n_skid++;
      end
    end else if (skid_full) begin
      out_q     = skid_q;
      out_full  = 1'b1;
      skid_full = 1'b0;
    end else begin
      out_q    = vif.in_data;
      out_full = in_fire;
    end
  endfunction

  function void check_outputs();
    if (!model_known) return;
    if ($isunknown({vif.in_ready, vif.out_valid})) begin
      fail("control output is X after reset");
      return;
    end
    if (vif.in_ready != !skid_full)
      fail($sformatf("o_ready %0b, skid %0b", vif.in_ready, skid_full));
    if (vif.out_valid != out_full)
      fail($sformatf("o_valid %0b, expected %0b", vif.out_valid, out_full));
    else if (out_full && vif.out_data !== out_q) begin
      fail($sformatf("o_data %h, expected %h", vif.out_data, out_q));
    end
  endfunction

  task run(int unsigned cycles);
    int unsigned reset_at;
    bit          held;
    reset_at      = cycles / 2 + $urandom_range(cycles / 8);
    vif.rst_n     = 1'b0;
    vif.in_valid  = 1'b0;
    vif.in_data   = '0;
    vif.out_ready = 1'b0;
    in_pct        = 50;
    out_pct       = 50;
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      @(posedge vif.clk);
      held = vif.rst_n && vif.in_valid && !vif.in_ready;
      model_edge();
      #1;
      if (cyc % 89 == 0) begin
        in_pct  = ($urandom_range(3) == 0) ? 100 : $urandom_range(100);
        out_pct = ($urandom_range(3) == 0) ? 100 : $urandom_range(100);
      end
      vif.rst_n     = !(cyc < 3 || (cyc >= reset_at && cyc < reset_at + 2));
      vif.out_ready = $urandom_range(99) < out_pct;
      if (!held) begin
        vif.in_valid = $urandom_range(99) < in_pct;
        vif.in_data  = data_t'({$urandom(), $urandom(), $urandom()});
      end
      @(negedge vif.clk);
      check_outputs();
    end
    if (n_in < cycles / 8 || n_out < cycles / 8 || n_skid == 0 || n_reset < 2) begin
      fail($sformatf("traffic too thin: %0d in, %0d out, %0d skid", n_in, n_out, n_skid));
    end
    $display("%s: %0d entries in, %0d out, %0d through the skid register, %0d errors", name, n_in,
             n_out, n_skid, errors);
  endtask
endclass
