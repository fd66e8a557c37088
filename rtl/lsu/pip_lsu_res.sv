// pip_lsu_res: LSU result port and bus-error event. Holds the resq_depth(LSU) result credits
// (pip_credit_cnt). A store completion (i_cpl_valid) takes a credit when one is available and
// has priority over a load token; a load token is offered only when o_ld_ok is high (credit
// available, no store completion). The chosen token is registered into o_res (one per cycle,
// the cycle after its credit is taken). o_buserr is registered: a read error of this cycle
// first; a write error of the same cycle is held one cycle (one held at most).
module pip_lsu_res
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Load tokens and store completions
    input  pip_res_t               i_ld_tok,
    output logic                   o_ld_ok,
    input  logic                   i_cpl_valid,
    input  pip_sbid_t              i_cpl_sb,
    output logic                   o_cpl_take,
    // Writeback result port
    output pip_res_t               o_res,
    input  logic                   i_res_credit,
    // PC table: written at issue, one entry per LIQ entry
    input  logic                   i_pc_we,
    input  liq_idx_t               i_pc_idx,
    input  logic        [XLEN-1:0] i_pc,
    // Bus-error events
    input  logic                   i_lerr_valid,
    input  lsu_berr_t              i_lerr,
    input  logic                   i_werr_valid,
    input  lsu_berr_t              i_werr,
    output pip_buserr_t            o_buserr
);

  localparam int unsigned CR_W = $clog2(resq_depth(32'(UNIT_LSU)) + 1);

  logic                cr_avail;
  logic                cr_take;
  logic     [CR_W-1:0] unused_cr_cnt;
  pip_res_t            res_nxt;
  pip_res_t            res_r;

  assign o_cpl_take = i_cpl_valid && cr_avail;
  assign o_ld_ok    = cr_avail && !i_cpl_valid;
  assign cr_take    = o_cpl_take || i_ld_tok.valid;

  pip_credit_cnt #(
      .CREDITS(resq_depth(32'(UNIT_LSU)))
  ) u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (cr_take),
      .i_give (i_res_credit),
      .o_avail(cr_avail),
      .o_count(unused_cr_cnt)
  );

  always_comb begin
    if (o_cpl_take) begin
      res_nxt       = '0;
      res_nxt.valid = 1'b1;
      res_nxt.sb_id = i_cpl_sb;
      res_nxt.last  = 1'b1;
    end else begin
      res_nxt = i_ld_tok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r.valid <= 1'b0;
    end else begin
      res_r.valid <= res_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_nxt.valid) begin
      res_r.sb_id   <= res_nxt.sb_id;
      res_r.word    <= res_nxt.word;
      res_r.lane_we <= res_nxt.lane_we;
      res_r.data    <= res_nxt.data;
      res_r.old     <= res_nxt.old;
      res_r.be_new  <= res_nxt.be_new;
      res_r.be_one  <= res_nxt.be_one;
      res_r.last    <= res_nxt.last;
      res_r.fflags  <= res_nxt.fflags;
      res_r.vxsat   <= res_nxt.vxsat;
      res_r.xres    <= res_nxt.xres;
    end
  end

  assign o_res = res_r;

  // PC table. The PC is needed only for a bus-error event, so it is stored once per LIQ entry
  // (written when the instruction is issued) instead of travelling with every load and store
  // through the back-end queues and the write table. An entry is read while its instruction is
  // in the LIQ or just after: a load's check ends before its completion (its last op waits
  // for it), a store's entry stays until its last B response is counted, and a freed slot is
  // written again only when a younger instruction allocated into it is issued (after its
  // accept, span, translation, resolution and commit), later than a held event reads it.
  logic [XLEN-1:0] pc_tab_r[LIQ_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_pc_we) pc_tab_r[i_pc_idx] <= i_pc;
  end

  // Bus-error event register and one held write event
  lsu_berr_t            berr_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // idx: only the PC table read uses it
  lsu_berr_t            berr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  lsu_berr_t            wpend_r;
  logic      [XLEN-1:0] berr_pc_r;

  always_comb begin
    if (i_lerr_valid) berr_nxt = i_lerr;
    else if (wpend_r.valid) berr_nxt = wpend_r;
    else if (i_werr_valid) berr_nxt = i_werr;
    else berr_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      berr_r  <= '0;
      wpend_r <= '0;
    end else begin
      berr_r <= berr_nxt;
      if (i_lerr_valid) begin
        if (i_werr_valid && !wpend_r.valid) wpend_r <= i_werr;
      end else if (wpend_r.valid) begin
        wpend_r <= i_werr_valid ? i_werr : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (berr_nxt.valid) berr_pc_r <= pc_tab_r[berr_nxt.idx];
  end

  always_comb begin
    o_buserr.valid = berr_r.valid;
    o_buserr.addr  = berr_r.addr;
    o_buserr.resp  = berr_r.resp;
    o_buserr.write = berr_r.write;
    o_buserr.pc    = berr_pc_r;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_res_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cpl_take && i_ld_tok.valid))
  else $error("pip_lsu_res: two result tokens in one cycle");

  a_ld_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ld_tok.valid |-> o_ld_ok)
  else $error("pip_lsu_res: load token without a credit");

  a_err_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_lerr_valid == i_lerr.valid) && (i_werr_valid == i_werr.valid))
  else $error("pip_lsu_res: bus-error event valid inconsistent");
`endif

endmodule
