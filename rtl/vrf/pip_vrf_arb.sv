// pip_vrf_arb: VRF read arbitration of the NRQ requesters onto the NRPORTS logical read ports
// and the NBANKS banks, oldest instruction first.
// Priority: age = (sb_id - i_sb_head) mod SB_DEPTH, smaller is older; equal ages go to the lower
//   requester index. Port stage: per logical port (rq_port()) the highest-priority active
//   requester is the port winner. Bank stage: per bank the highest-priority port winner whose
//   word[1:0] is that bank is granted. So at most one grant per port and per bank, and the
//   highest-priority active request is always granted.
// o_conflict: port winners that were not granted (they lost only to a bank conflict).
// o_bank_re/o_bank_word: per bank, a read is granted and the word it reads.
// Latency: combinational. Structure, for a short request-to-grant path: the pairwise priorities
//   come from the sb_id compares and one compare of each sb_id with the head (no age subtract);
//   a requester is granted when it is its port's winner and no port winner of another port with
//   the same bank has priority (same-bank terms from the word bits, in parallel), so the grant
//   needs neither a per-bank decode of the winners nor an OR over the banks.
// i_clk and i_rst_n clock the assertions only.
module pip_vrf_arb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset (assertions only)
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Requests and age reference
    input  pip_vrf_rreq_t              i_rreq     [NRQ],
    input  pip_sbid_t                  i_sb_head,
    input  logic                       i_en,              // arbitration allowed this cycle
    // Grants
    output logic          [   NRQ-1:0] o_grant,
    output logic          [   NRQ-1:0] o_conflict,
    // Per-bank read
    output logic          [NBANKS-1:0] o_bank_re,
    output pip_word_t     [NBANKS-1:0] o_bank_word
);

  if (SB_DEPTH != (1 << SB_IDX_W)) begin : gen_sb_depth_check
    $error("pip_vrf_arb: SB_DEPTH must be a power of two (age is taken modulo 2**SB_IDX_W)");
  end
  if (NBANKS != (1 << BANK_W)) begin : gen_banks_check
    $error("pip_vrf_arb: NBANKS must be a power of two");
  end

  logic [NRQ-1:0]          req;  // active requests
  logic [NRQ-1:0]          ahead;  // sb_id at or above the head: not wrapped
  logic [NRQ-1:0][NRQ-1:0] prio;  // prio[i][j]: requester i has priority over j
  logic [NRQ-1:0][NRQ-1:0] same_bank;
  logic [NRQ-1:0]          port_win;
  logic [NRQ-1:0]          grant;

  for (genvar i = 0; i < NRQ; i++) begin : gen_req
    assign req[i]   = i_en && i_rreq[i].valid;
    assign ahead[i] = (i_rreq[i].sb_id >= i_sb_head);
  end

  // Age order without the subtract: two entries on the same side of the head (both at or above
  // it, or both wrapped below it) are ordered by sb_id; otherwise the one at or above the head
  // is older. Ties (same entry) go to the lower requester index.
  for (genvar i = 0; i < NRQ; i++) begin : gen_prio_row
    for (genvar j = 0; j < NRQ; j++) begin : gen_prio_col
      if (i < j) begin : gen_upper
        assign prio[i][j] = (ahead[i] == ahead[j]) ? (i_rreq[i].sb_id <= i_rreq[j].sb_id) :
            ahead[i];
      end else if (i > j) begin : gen_lower
        assign prio[i][j] = !prio[j][i];
      end else begin : gen_diag
        assign prio[i][j] = 1'b1;
      end
      assign same_bank[i][j] = (i_rreq[i].word[BANK_W-1:0] == i_rreq[j].word[BANK_W-1:0]);
    end
  end

  // Port stage: no active member of the same port has priority. Ports 0 to 5 have a single
  // member, so their winner is the request itself.
  always_comb begin
    for (int unsigned i = 0; i < NRQ; i++) begin
      port_win[i] = req[i];
      for (int unsigned j = 0; j < NRQ; j++) begin
        if (j != i && rq_port(j) == rq_port(i) && req[j] && prio[j][i]) port_win[i] = 1'b0;
      end
    end
  end

  // Bank stage: no port winner of another port reads the same bank with priority.
  always_comb begin
    for (int unsigned i = 0; i < NRQ; i++) begin
      grant[i] = port_win[i];
      for (int unsigned j = 0; j < NRQ; j++) begin
        if (rq_port(j) != rq_port(i) && port_win[j] && same_bank[j][i] && prio[j][i]) begin
          grant[i] = 1'b0;
        end
      end
    end
  end

  assign o_grant    = grant;
  assign o_conflict = port_win & ~grant;

  // Per bank: read enable and the word of the granted request (at most one per bank).
  always_comb begin
    for (int unsigned b = 0; b < NBANKS; b++) begin
      o_bank_re[b]   = 1'b0;
      o_bank_word[b] = '0;
      for (int unsigned i = 0; i < NRQ; i++) begin
        if (grant[i] && (i_rreq[i].word[BANK_W-1:0] == BANK_W'(b))) begin
          o_bank_re[b]   = 1'b1;
          o_bank_word[b] = o_bank_word[b] | i_rreq[i].word;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Reference, written from the specification and checked pair by pair: ages from the
  // subtract (sb_id - head) mod SB_DEPTH, the port stage and the bank stage. Every check is one
  // expression, so the formal proof (dv/formal, the test plan's "Formal") proves these same
  // assertions.
  function automatic logic [NRQ-1:0] port_members(int unsigned p);
    logic [NRQ-1:0] mask;
    for (int unsigned rq = 0; rq < NRQ; rq++) begin
      mask[rq] = (rq_port(rq) == p);
    end
    return mask;
  endfunction

  logic      [   NRQ-1:0]          ref_req;  // active requests, formed again here
  pip_sbid_t [   NRQ-1:0]          ref_age;
  logic      [   NRQ-1:0][NRQ-1:0] ref_before;  // ref_before[j][i]: j is served before i
  logic      [NBANKS-1:0][NRQ-1:0] ref_in_bank;
  logic      [   NRQ-1:0]          ref_port_win;
  logic      [   NRQ-1:0]          ref_grant;
  logic      [   NRQ-1:0]          ref_oldest;

  for (genvar i = 0; i < NRQ; i++) begin : gen_ref_age
    assign ref_req[i] = i_en && i_rreq[i].valid;
    assign ref_age[i] = i_rreq[i].sb_id - i_sb_head;
    for (genvar j = 0; j < NRQ; j++) begin : gen_ref_before
      assign ref_before[j][i] = (ref_age[j] < ref_age[i]) ||
          ((ref_age[j] == ref_age[i]) && (j < i));
    end
    for (genvar b = 0; b < NBANKS; b++) begin : gen_ref_bank
      assign ref_in_bank[b][i] = (i_rreq[i].word[BANK_W-1:0] == BANK_W'(b));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NRQ; i++) begin
      ref_port_win[i] = ref_req[i];
      ref_oldest[i]   = ref_req[i];
      for (int unsigned j = 0; j < NRQ; j++) begin
        if (ref_req[j] && ref_before[j][i]) begin
          ref_oldest[i] = 1'b0;
          if (rq_port(j) == rq_port(i)) begin
            ref_port_win[i] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NRQ; i++) begin
      ref_grant[i] = ref_port_win[i];
      for (int unsigned j = 0; j < NRQ; j++) begin
        if ((rq_port(
                j
            ) != rq_port(
                i
            )) && ref_port_win[j] && ref_before[j][i] &&
                (i_rreq[j].word[BANK_W-1:0] == i_rreq[i].word[BANK_W-1:0])) begin
          ref_grant[i] = 1'b0;
        end
      end
    end
  end

  a_port_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_win == ref_port_win)
  else $error("pip_vrf_arb: port winners differ from the oldest request of each port");
  a_bank_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant == ref_grant)
  else $error("pip_vrf_arb: grants differ from the oldest port winner of each bank");
  a_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_conflict == (ref_port_win & ~o_grant))
  else $error("pip_vrf_arb: conflict flags differ from the port winners not granted");
  a_oldest_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ref_oldest & ~o_grant) == '0)
  else $error("pip_vrf_arb: the oldest active request is not granted");
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~ref_req) == '0)
  else $error("pip_vrf_arb: grant without an active request");

  for (genvar p = 0; p < NRPORTS; p++) begin : gen_port_check
    localparam logic [NRQ-1:0] MEMBERS = port_members(p);
    logic [NRQ-1:0] chk_port_grant;
    assign chk_port_grant = o_grant & MEMBERS;
    a_one_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (chk_port_grant & (chk_port_grant - 1'b1)) == '0)
    else $error("pip_vrf_arb: two grants on logical port %0d", p);
  end

  for (genvar b = 0; b < NBANKS; b++) begin : gen_bank_check
    logic      [NRQ-1:0] chk_bank_grant;
    pip_word_t           chk_word;
    assign chk_bank_grant = o_grant & ref_in_bank[b];
    always_comb begin
      chk_word = '0;
      for (int unsigned i = 0; i < NRQ; i++) begin
        if (chk_bank_grant[i]) begin
          chk_word = i_rreq[i].word;
        end
      end
    end
    a_one_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (chk_bank_grant & (chk_bank_grant - 1'b1)) == '0)
    else $error("pip_vrf_arb: two grants on bank %0d", b);
    a_bank_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bank_re[b] == (chk_bank_grant != '0)) && (!o_bank_re[b] || (o_bank_word[b] == chk_word)))
    else $error("pip_vrf_arb: bank %0d read enable or word differs from its grant", b);
  end
`endif

endmodule
