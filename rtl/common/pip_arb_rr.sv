// pip_arb_rr: round-robin arbiter among N requesters with a one-hot grant.
// A pointer P (reset 0) gives the priority order P, P+1, ..., N-1, 0, ..., P-1; the grant goes to
// the first requester in that order. The grant is combinational from i_req and the pointer.
// Advancing cycle: ADVANCE_ON_ACCEPT = 0: every cycle with a grant; ADVANCE_ON_ACCEPT = 1: every
// cycle with a grant and i_accept high. After an advancing grant to g, P = g+1 (0 after N-1).
// The grant is not locked: it follows i_req from the same pointer until accepted.
// Implementation: the pointer is held as a mask of the requesters above the last grant; a
// masked and an unmasked lowest-index pick are formed in parallel and the masked one wins.
module pip_arb_rr #(
    parameter  int unsigned N                 = 4,
    parameter  bit          ADVANCE_ON_ACCEPT = 1'b0,
    localparam int unsigned IDX_W             = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Requests and grant
    input  logic [    N-1:0] i_req,
    input  logic             i_accept,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  if (N < 1) begin : gen_n_check
    $error("pip_arb_rr: N must be at least 1");
  end

  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;
  logic         advance;

  assign req_masked   = i_req & mask_r;

  // Lowest-index pick: x & -x isolates the lowest set bit.
  assign grant_masked = req_masked & (~req_masked + 1'b1);
  assign grant_plain  = i_req & (~i_req + 1'b1);
  assign o_grant      = (req_masked != '0) ? grant_masked : grant_plain;
  assign o_valid      = (i_req != '0);

  // One-hot to index
  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      o_grant_idx |= o_grant[i] ? IDX_W'(i) : '0;
    end
  end

  if (ADVANCE_ON_ACCEPT) begin : gen_adv_accept
    assign advance = o_valid && i_accept;
  end else begin : gen_adv_grant
    logic unused_accept;
    assign unused_accept = i_accept;
    assign advance       = o_valid;
  end

  // New mask: every requester above the granted one, i.e. ~(grant | grant-1) = ~((grant<<1)-1).
  always_comb begin
    mask_nxt = mask_r;
    if (advance) begin
      mask_nxt = ~(o_grant | (o_grant - 1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  // Every check is one expression, so the formal proof (dv/formal, the test plan's "Formal")
  // proves these same assertions.
  localparam int unsigned WAIT_W = $clog2(N + 1);
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(N - 1);

  // Pointer P from the mask: the mask holds the requesters at and above P, so P is the number
  // of zero bits; an empty mask (after a grant to N-1) acts as P = 0.
  logic [WAIT_W-1:0] chk_ptr;
  always_comb begin
    chk_ptr = '0;
    for (int unsigned i = 0; i < N; i++) begin
      chk_ptr += WAIT_W'(!mask_r[i]);
    end
    if (chk_ptr == WAIT_W'(N)) begin
      chk_ptr = '0;
    end
  end

  // Registered grant of the previous advancing cycle, for the pointer update check.
  logic             chk_adv_r;
  logic [IDX_W-1:0] chk_adv_idx_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_adv_r     <= 1'b0;
      chk_adv_idx_r <= '0;
    end else begin
      chk_adv_r     <= advance;
      chk_adv_idx_r <= o_grant_idx;
    end
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & (o_grant - 1'b1)) == '0)
  else $error("pip_arb_rr: grant not one-hot");
  a_grant_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("pip_arb_rr: grant to a requester that does not request");
  a_grant_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant != '0) == (i_req != '0))
  else $error("pip_arb_rr: no grant while requests are pending");
  a_idx_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant == '0) || o_grant[o_grant_idx])
  else $error("pip_arb_rr: grant index does not match grant");
  // The mask is a run of ones above a run of zeros: its complement is 2**P - 1.
  a_mask_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~mask_r & (~mask_r + 1'b1)) == '0)
  else $error("pip_arb_rr: priority mask is not a pointer");
  // After an advancing grant to g the pointer is g + 1 (0 after N - 1).
  a_ptr_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !chk_adv_r || (chk_ptr == ((32'(chk_adv_idx_r) == N - 1) ? '0 : WAIT_W'(chk_adv_idx_r) + 1'b1)))
  else $error("pip_arb_rr: pointer not moved past the last grant");

  // Cyclic order from the pointer: no requester before the granted one in the order P, P+1, ...
  for (genvar j = 0; j < N; j++) begin : gen_order_check
    logic [N-1:0] before_j;  // requesters that come before j in the order from P
    for (genvar k = 0; k < N; k++) begin : gen_before
      if (k < j) begin : gen_lower
        assign before_j[k] = mask_r[k] || !mask_r[j];
      end else if (k > j) begin : gen_upper
        assign before_j[k] = mask_r[k] && !mask_r[j];
      end else begin : gen_self
        assign before_j[k] = 1'b0;
      end
    end
    a_rr_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_grant[j] || ((i_req & before_j) == '0))
    else $error("pip_arb_rr: grant to %0d skips an earlier requester in round-robin order", j);
  end

  // Fairness: chk_wait_r[i] counts the advancing cycles that requester i lost since its last
  // advancing grant or its last cycle without a request. Each loss moves the pointer at least
  // one step towards i, so i waits at most N - 1 advancing cycles; the remaining distance
  // bounds the wait already spent.
  for (genvar i = 0; i < N; i++) begin : gen_wait_check
    logic [WAIT_W-1:0] chk_wait_r;
    logic [WAIT_W-1:0] chk_dist;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[i] || (advance && o_grant[i])) begin
        chk_wait_r <= '0;
      end else if (advance && (chk_wait_r != WAIT_MAX)) begin
        chk_wait_r <= chk_wait_r + 1'b1;
      end
    end
    assign chk_dist = (WAIT_W'(i) >= chk_ptr) ? WAIT_W'(i) - chk_ptr :
        WAIT_W'(i) + WAIT_W'(N) - chk_ptr;
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_req[i] || ((32'(chk_wait_r) + 32'(chk_dist)) <= N - 1))
    else $error("pip_arb_rr: requester %0d waits longer than N - 1 grants", i);
  end

`ifndef FORMAL
  // X checks: the formal model is two-valued.
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_accept}))
  else $error("pip_arb_rr: control input unknown");
`endif
`endif

endmodule
