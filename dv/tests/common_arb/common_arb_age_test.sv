// Random requests and ages, checked against the common-cells specification of pip_arb_age:
// requester i wins when it requests and, against every other requester j, its age is
// smaller, or equal with i < j. The arbiter has no state; each vector is checked after it
// settles. Small AGE_W makes ties frequent.
class common_arb_age_test #(
    int unsigned N     = 4,
    int unsigned AGE_W = 3
);
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  virtual common_arb_age_if #(
      .N(N),
      .AGE_W(AGE_W),
      .IDX_W(IDX_W)
  ) vif;
  string name;
  int unsigned errors;
  int unsigned n_tie;
  int unsigned n_grant;

  function new(string inst_name,
               virtual common_arb_age_if #(
                   .N(N),
                   .AGE_W(AGE_W),
                   .IDX_W(IDX_W)
               ) inst_vif);
    name = inst_name;
    vif  = inst_vif;
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 10) $display("%0t %s: %s", $time, name, what);
  endfunction

  function int winner();
    int best;
    best = -1;
    for (int i = 0; i < int'(N); i++) begin
      if (!vif.req[i]) continue;
      if (best < 0 || vif.age[i] < vif.age[best]) best = i;
      else if (vif.age[i] == vif.age[best]) n_tie++;
    end
    return best;
  endfunction

  function void check_outputs();
    int           g;
    logic [N-1:0] exp_grant;
    g         = winner();
    exp_grant = (g >= 0) ? N'(1) << g : '0;
    if (g >= 0) n_grant++;
    if ($isunknown({vif.grant, vif.grant_idx, vif.valid})) begin
      fail("output is X");
      return;
    end
    if (vif.grant != exp_grant) begin
      fail($sformatf(
           "o_grant %b for requests %b ages %h, expected %b", vif.grant, vif.req, vif.age, exp_grant
           ));
    end
    if (vif.grant_idx != IDX_W'((g >= 0) ? g : 0)) begin
      fail($sformatf("o_grant_idx %0d, expected %0d", vif.grant_idx, (g >= 0) ? g : 0));
    end
    if (vif.valid != (g >= 0)) fail($sformatf("o_valid %0b for requests %b", vif.valid, vif.req));
  endfunction

  task run(int unsigned vectors);
    vif.rst_n = 1'b0;
    vif.req   = '0;
    vif.age   = '0;
    for (int unsigned v = 0; v < vectors; v++) begin
      @(posedge vif.clk);
      #1;
      vif.rst_n = (v >= 2);
      for (int unsigned i = 0; i < N; i++) begin
        vif.req[i] = ($urandom_range(99) < ((v % 3 == 0) ? 90 : 40));
        // Ranks: mostly distinct small numbers, sometimes extremes
        case ($urandom_range(
            3
        ))
          0: vif.age[i] = '0;
          1: vif.age[i] = '1;
          default: vif.age[i] = AGE_W'($urandom());
        endcase
      end
      @(negedge vif.clk);
      check_outputs();
    end
    if (n_grant < vectors / 2 || (N > 1 && n_tie == 0)) begin
      fail($sformatf("traffic too thin: %0d grants, %0d ties", n_grant, n_tie));
    end
    $display("%s: %0d vectors, %0d grants, %0d ties, %0d errors", name, vectors, n_grant, n_tie,
             errors);
  endtask
endclass
