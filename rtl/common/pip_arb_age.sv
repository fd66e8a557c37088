// pip_arb_age: grants the oldest of N requesters; one-hot grant, no state.
// i_age[i] is the age rank of requester i, smaller is older (the VRF bank arbiter and the write
// channels pass the position relative to the scoreboard head). Requester i wins when it
// requests and, for every other requesting j, i_age[i] < i_age[j], or the ranks are equal and
// i < j (ties go to the lower index).
// Latency: combinational. Structure: an N x N compare matrix (only i < j compared, the lower
// triangle is the complement) and one AND reduction per row, so the depth is one AGE_W-bit
// compare plus a log2(N) AND tree with no serial chain.
// i_clk and i_rst_n clock the assertions only.
module pip_arb_age #(
    parameter  int unsigned N     = 4,
    parameter  int unsigned AGE_W = 3,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset (assertions only)
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Requests with age ranks, and grant
    input  logic [    N-1:0]            i_req,
    input  logic [    N-1:0][AGE_W-1:0] i_age,
    output logic [    N-1:0]            o_grant,
    output logic [IDX_W-1:0]            o_grant_idx,
    output logic                        o_valid
);

  if (N < 1) begin : gen_n_check
    $error("pip_arb_age: N must be at least 1");
  end
  if (AGE_W < 1) begin : gen_age_w_check
    $error("pip_arb_age: AGE_W must be at least 1");
  end

  // older[i][j]: requester i is preferred over requester j.
  logic [N-1:0][N-1:0] older;
  // beats[i][j]: requester i is not blocked by j (j does not request, or i is preferred).
  logic [N-1:0][N-1:0] beats;

  for (genvar i = 0; i < N; i++) begin : gen_row
    for (genvar j = 0; j < N; j++) begin : gen_col
      if (i < j) begin : gen_upper
        assign older[i][j] = (i_age[i] <= i_age[j]);
      end else if (i > j) begin : gen_lower
        assign older[i][j] = !older[j][i];
      end else begin : gen_diag
        assign older[i][j] = 1'b1;
      end
      assign beats[i][j] = older[i][j] || !i_req[j];
    end
    assign o_grant[i] = i_req[i] && (&beats[i]);
  end

  assign o_valid = (i_req != '0);

  // A single requester needs no compare.
  if (N == 1) begin : gen_single
    logic unused_age;
    assign unused_age = ^i_age;
  end

  // One-hot to index
  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      o_grant_idx |= o_grant[i] ? IDX_W'(i) : '0;
    end
  end

`ifndef SYNTHESIS
  // Every check is one expression, so the formal proof (dv/formal, the test plan's "Formal")
  // proves these same assertions.
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & (o_grant - 1'b1)) == '0)
  else $error("pip_arb_age: grant not one-hot");
  a_grant_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("pip_arb_age: grant to a requester that does not request");
  a_grant_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant != '0) == (i_req != '0))
  else $error("pip_arb_age: no grant while requests are pending");
  a_idx_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant == '0) || o_grant[o_grant_idx])
  else $error("pip_arb_age: grant index does not match grant");

  // Oldest first: no requester j is older than the granted one, or as old with a lower index.
  for (genvar i = 0; i < N; i++) begin : gen_oldest_check
    logic [N-1:0] chk_before;  // requesters that must win over i
    for (genvar j = 0; j < N; j++) begin : gen_before
      assign chk_before[j] = (i_age[j] < i_age[i]) || ((i_age[j] == i_age[i]) && (j < i));
    end
    a_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_grant[i] || ((i_req & chk_before) == '0))
    else $error("pip_arb_age: grant to %0d while an older requester waits", i);
  end

`ifndef FORMAL
  // X check: the formal model is two-valued.
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_req))
  else $error("pip_arb_age: request unknown");
`endif
`endif

endmodule
