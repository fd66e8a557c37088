// pip_vrf_arb: VRF read arbitration of the NRQ requesters onto the NRPORTS logical read ports
// and the NBANKS banks, oldest instruction first.
// Priority: age = (sb_id - i_sb_head) mod SB_DEPTH, smaller is older; equal ages go to the lower
//   requester index. Port stage: per logical port (rq_port()) the highest-priority active
//   requester is the port winner. Bank stage: per bank the highest-priority port winner whose
//   word[1:0] is that bank is granted. So at most one grant per port and per bank, and the
//   highest-priority active request is always granted.
// o_conflict: port winners that were not granted (they lost only to a bank conflict).
// o_bank_re/o_bank_word: per bank, a read is granted and the word it reads.
// Latency: combinational. The grants are used in the request cycle (bank read enable and row
//   of every slice); the age compares are shared by both stages.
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

  localparam int unsigned IDX_W = $clog2(NRQ);

  if (SB_DEPTH != (1 << SB_IDX_W)) begin : gen_sb_depth_check
    $error("pip_vrf_arb: SB_DEPTH must be a power of two (age is taken modulo 2**SB_IDX_W)");
  end
  if (NBANKS != (1 << BANK_W)) begin : gen_banks_check
    $error("pip_vrf_arb: NBANKS must be a power of two");
  end

  // Requesters that belong to logical port p.
  function automatic logic [NRQ-1:0] port_members(int unsigned p);
    logic [NRQ-1:0] mask;
    for (int unsigned rq = 0; rq < NRQ; rq++) begin
      mask[rq] = (rq_port(rq) == p);
    end
    return mask;
  endfunction

  logic [    NRQ-1:0]               req;
  logic [    NRQ-1:0][SB_IDX_W-1:0] age;
  logic [NRPORTS-1:0][     NRQ-1:0] port_grant;
  logic [    NRQ-1:0]               port_win;
  logic [ NBANKS-1:0][     NRQ-1:0] bank_req;
  logic [ NBANKS-1:0][     NRQ-1:0] bank_grant;

  // Active requests and their age relative to the scoreboard head (wraps modulo SB_DEPTH).
  for (genvar i = 0; i < NRQ; i++) begin : gen_req
    assign req[i] = i_en && i_rreq[i].valid;
    assign age[i] = i_rreq[i].sb_id - i_sb_head;
  end

  // Port stage: one oldest-first arbiter per logical port over that port's members. The masked
  // requesters are constant zero, so synthesis keeps only the compares among members.
  for (genvar p = 0; p < NRPORTS; p++) begin : gen_port
    localparam logic [NRQ-1:0] MEMBERS = port_members(p);
    logic [IDX_W-1:0] unused_idx;
    logic             unused_valid;

    pip_arb_age #(
        .N    (NRQ),
        .AGE_W(SB_IDX_W)
    ) u_port_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (req & MEMBERS),
        .i_age      (age),
        .o_grant    (port_grant[p]),
        .o_grant_idx(unused_idx),
        .o_valid    (unused_valid)
    );
  end

  always_comb begin
    port_win = '0;
    for (int unsigned p = 0; p < NRPORTS; p++) begin
      port_win |= port_grant[p];
    end
  end

  // Bank stage: one oldest-first arbiter per bank over the port winners that read it.
  for (genvar b = 0; b < NBANKS; b++) begin : gen_bank
    logic [IDX_W-1:0] unused_idx;

    for (genvar i = 0; i < NRQ; i++) begin : gen_bank_req
      assign bank_req[b][i] = port_win[i] && (i_rreq[i].word[BANK_W-1:0] == BANK_W'(b));
    end

    pip_arb_age #(
        .N    (NRQ),
        .AGE_W(SB_IDX_W)
    ) u_bank_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (bank_req[b]),
        .i_age      (age),
        .o_grant    (bank_grant[b]),
        .o_grant_idx(unused_idx),
        .o_valid    (o_bank_re[b])
    );

    // Word of the granted request (one-hot select).
    always_comb begin
      o_bank_word[b] = '0;
      for (int unsigned i = 0; i < NRQ; i++) begin
        o_bank_word[b] |= bank_grant[b][i] ? i_rreq[i].word : '0;
      end
    end
  end

  always_comb begin
    o_grant = '0;
    for (int unsigned b = 0; b < NBANKS; b++) begin
      o_grant |= bank_grant[b];
    end
  end

  assign o_conflict = port_win & ~o_grant;

`ifndef SYNTHESIS
  // Reference: the highest-priority active request over all requesters.
  logic [  NRQ-1:0] oldest;
  logic [IDX_W-1:0] unused_oldest_idx;
  logic             unused_oldest_valid;

  pip_arb_age #(
      .N    (NRQ),
      .AGE_W(SB_IDX_W)
  ) u_oldest (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_age      (age),
      .o_grant    (oldest),
      .o_grant_idx(unused_oldest_idx),
      .o_valid    (unused_oldest_valid)
  );

  a_oldest_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (oldest & ~o_grant) == '0)
  else $error("pip_vrf_arb: the oldest active request is not granted");

  for (genvar p = 0; p < NRPORTS; p++) begin : gen_port_check
    localparam logic [NRQ-1:0] MEMBERS = port_members(p);
    a_one_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant & MEMBERS))
    else $error("pip_vrf_arb: two grants on logical port %0d", p);
  end

  for (genvar b = 0; b < NBANKS; b++) begin : gen_bank_check
    a_one_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_grant[b]))
    else $error("pip_vrf_arb: two grants on bank %0d", b);
  end

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~req) == '0)
  else $error("pip_vrf_arb: grant without an active request");
`endif

endmodule
