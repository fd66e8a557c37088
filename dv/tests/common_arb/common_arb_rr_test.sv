// Random requests and cycle-exact checking of one pip_arb_rr instance.
// Reference model from the common-cells specification: a pointer P (reset 0) orders the
// requesters P, P+1, ..., N-1, 0, ..., P-1; the grant goes to the first requester in that
// order; after an advancing grant to g (every grant, or every accepted grant when
// ADVANCE_ON_ACCEPT = 1) P becomes g+1 modulo N. Requesters are either random or persistent
// (they hold their request until granted and accepted), and a persistent requester must be
// granted within N advancing cycles. Requests change 1 time unit after the rising edge;
// outputs are compared at the falling edge.
class common_arb_rr_test #(
    int unsigned N   = 4,
    bit          ADV = 1'b0
);
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  virtual common_arb_rr_if #(
      .N(N),
      .IDX_W(IDX_W)
  ) vif;
  string name;
  bit model_known;
  int unsigned ptr;
  int unsigned wait_adv[N];  // advancing cycles a persistent request has waited
  bit persistent[N];
  int unsigned errors;
  int unsigned n_grant;
  int unsigned n_advance;
  int unsigned n_contended;
  int unsigned max_wait;
  int unsigned n_reset;
  int unsigned req_pct;

  function new(
  string inst_name,
  virtual common_arb_rr_if #(
      .N(N),
      .IDX_W(IDX_W)
  ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  // Index of the expected grant for the current requests, or -1 when none
  function int winner();
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i;
      i = (ptr + k) % N;
      if (vif.req[i]) return int'(i);
    end
    return -1;
  endfunction

  function void model_edge();
    int g;
    bit advance;
    if (!vif.rst_n) begin
      ptr         = 0;
      model_known = 1'b1;
      foreach (wait_adv[i]) wait_adv[i] = 0;
      n_reset++;
      return;
    end
    if (!model_known) return;
    g = winner();
    advance = (g >= 0) && (!ADV || vif.accept);
    if (g >= 0) n_grant++;
    if ($countones(vif.req) > 1) n_contended++;
    if (!advance) return;
    n_advance++;
    for (int unsigned i = 0; i < N; i++) begin
      if (int'(i) == g || !vif.req[i]) begin
        wait_adv[i] = 0;
      end else begin
        wait_adv[i]++;
        if (persistent[i] && wait_adv[i] > max_wait) max_wait = wait_adv[i];
        if (persistent[i] && wait_adv[i] >= N) fail($sformatf("requester %0d starved", i));
      end
    end
    ptr = (g == int'(N) - 1) ? 0 : g + 1;
  endfunction

  function void check_outputs();
    int           g;
    logic [N-1:0] exp_grant;
    if (!model_known) return;
    g         = winner();
    exp_grant = (g >= 0) ? N'(1) << g : '0;
    if ($isunknown({vif.grant, vif.grant_idx, vif.valid})) begin
      fail("output is X");
      return;
    end
    if (vif.grant != exp_grant) begin
      fail(
          $sformatf(
          "o_grant %b for requests %b, pointer %0d, expected %b", vif.grant, vif.req, ptr, exp_grant
          ));
    end
    if (vif.grant_idx != IDX_W'((g >= 0) ? g : 0)) begin
      fail($sformatf("o_grant_idx %0d, expected %0d", vif.grant_idx, (g >= 0) ? g : 0));
    end
    if (vif.valid != (g >= 0)) fail($sformatf("o_valid %0b for requests %b", vif.valid, vif.req));
  endfunction

  task run(int unsigned cycles);
    int unsigned reset_at;
    logic [N-1:0] held;
    reset_at = cycles / 2 + $urandom_range(cycles / 8);
    vif.rst_n  = 1'b0;
    vif.req    = '0;
    vif.accept = 1'b0;
    req_pct    = 50;
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      @(posedge vif.clk);
      // A persistent request stays until it is granted in an advancing cycle
      held = '0;
      for (int unsigned i = 0; i < N; i++) begin
        held[i] = persistent[i] && vif.req[i] && !(vif.grant[i] && (!ADV || vif.accept));
      end
      model_edge();
      #1;
      if (cyc % 83 == 0) begin
        req_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(10, 90);
        foreach (persistent[i]) persistent[i] = ($urandom_range(1) == 0);
      end
      vif.rst_n = !(cyc < 3 || (cyc >= reset_at && cyc < reset_at + 2));
      for (int unsigned i = 0; i < N; i++) begin
        vif.req[i] = held[i] || ($urandom_range(99) < req_pct);
      end
      vif.accept = ($urandom_range(99) < 70);
      @(negedge vif.clk);
      check_outputs();
    end
    if (n_advance < cycles / 4 || (N > 1 && n_contended < cycles / 8) || n_reset < 2 ||
        (N > 1 && max_wait == 0)) begin
      fail($sformatf(
           "traffic too thin: %0d advancing grants, %0d contended cycles", n_advance, n_contended));
    end
    $display("%s: %0d grants, %0d advancing, %0d contended cycles, longest wait %0d, %0d errors",
             name, n_grant, n_advance, n_contended, max_wait, errors);
  endtask
endclass
