// fv_vrf_arb: formal harness of pip_vrf_arb (the test plan, "Formal"). Every request (valid,
// instruction, role, word), the scoreboard head, the enable and the reset are free inputs; the
// first cycle is a reset cycle. The proved properties are the assertions at the end of
// pip_vrf_arb.
module fv_vrf_arb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset
    input logic                    i_clk,
    input logic                    i_rst_n,
    // Requests and age reference, unconstrained
    input pip_vrf_rreq_t [NRQ-1:0] i_rreq,
    input pip_sbid_t               i_sb_head,
    input logic                    i_en
);

  // Formal-only initial value: the solver starts in a reset cycle.
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  pip_vrf_rreq_t              rreq             [NRQ];
  logic          [   NRQ-1:0] unused_grant;
  logic          [   NRQ-1:0] unused_conflict;
  logic          [NBANKS-1:0] unused_bank_re;
  pip_word_t     [NBANKS-1:0] unused_bank_word;

  for (genvar i = 0; i < NRQ; i++) begin : gen_rreq
    assign rreq[i] = i_rreq[i];
  end

  pip_vrf_arb u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rreq     (rreq),
      .i_sb_head  (i_sb_head),
      .i_en       (i_en),
      .o_grant    (unused_grant),
      .o_conflict (unused_conflict),
      .o_bank_re  (unused_bank_re),
      .o_bank_word(unused_bank_word)
  );

endmodule
