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
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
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
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_accept}))
  else $error("pip_arb_rr: control input unknown");
`endif

endmodule
