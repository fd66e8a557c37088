// fv_wb: formal harness of pip_wb's allocation and credits (the test plan, "Formal"). The
// environment is each source's credit counter: it starts with resq_depth(s) credits, a push
// takes one, a credit pulse of pip_wb returns one, and a source pushes only while it holds a
// credit. The control fields of the tokens (instruction, word, lane enables, last), the
// allocation, the scoreboard head and the reset are free; the data, old-destination,
// byte-enable, flag and scalar-result fields are zero, as no proved property reads them (the
// merge and the encoder are checked by the writeback bench). The first cycle is a reset cycle.
// The proved properties are the assertions at the end of pip_wb.
module fv_wb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset
    input logic                              i_clk,
    input logic                              i_rst_n,
    // Token control fields per source, unconstrained but for the credits
    input logic       [NRES-1:0]             i_valid,
    input pip_sbid_t  [NRES-1:0]             i_sb_id,
    input pip_word_t  [NRES-1:0]             i_word,
    input logic       [NRES-1:0][NLANES-1:0] i_lane_we,
    input logic       [NRES-1:0]             i_last,
    // Scheduler side, unconstrained
    input pip_alloc_t                        i_alloc,
    input pip_sbid_t                         i_sb_head
);

  localparam int unsigned CRED_W = $clog2(RESQ_DEPTH_MAX + 1) + 1;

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

  pip_res_t    res                 [NRES];
  logic        res_credit          [NRES];
  pip_vrf_wr_t unused_vrf_wr       [NWCH];
  pip_wprog_t  unused_wprog        [NWCH];
  logic        unused_retire_valid;
  pip_sbid_t   unused_retire_sb;
  logic        unused_cpl_valid;
  pip_cpl_t    unused_cpl;

  for (genvar s = 0; s < NRES; s++) begin : gen_src
    // The source's credit counter.
    logic [CRED_W-1:0] cred_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cred_r <= CRED_W'(resq_depth(s));
      end else begin
        cred_r <= cred_r - CRED_W'(res[s].valid) + CRED_W'(res_credit[s]);
      end
    end

    always_comb begin
      res[s]         = '0;
      res[s].valid   = i_valid[s] && (cred_r != '0);
      res[s].sb_id   = i_sb_id[s];
      res[s].word    = i_word[s];
      res[s].lane_we = i_lane_we[s];
      res[s].last    = i_last[s];
    end
  end

  logic [MBIST_W-1:0] unused_mbist_rdata;

  pip_wb u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_res         (res),
      .o_res_credit  (res_credit),
      .o_vrf_wr      (unused_vrf_wr),
      .o_wprog       (unused_wprog),
      .i_alloc       (i_alloc),
      .i_sb_head     (i_sb_head),
      .o_retire_valid(unused_retire_valid),
      .o_retire_sb   (unused_retire_sb),
      .o_cpl_valid   (unused_cpl_valid),
      .o_cpl         (unused_cpl),
      .i_scan_en     (1'b0),
      .i_mbist_en    ('0),
      .i_mbist_we    (1'b0),
      .i_mbist_addr  ('0),
      .i_mbist_wdata ('0),
      .o_mbist_rdata (unused_mbist_rdata)
  );

endmodule
