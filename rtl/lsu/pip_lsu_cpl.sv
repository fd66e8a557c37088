// pip_lsu_cpl: completion side of the LSU. The result port (pip_lsu_res: credits, a store
// completion before a load token, bus-error event), the scalar ordering handshake with the tag
// table of memory instructions (pip_lsu_ord), and the idle flag.
// o_res and o_buserr are registered by pip_lsu_res; o_ord_ready is combinational from i_ord_*
// and i_disp_tag over the registered tag table. o_idle (registered): no pending instruction in
// the tag table, the LIQ empty, no allocation in this cycle and every path (i_busy) idle.
module pip_lsu_cpl
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Load tokens and store completions
    input  pip_res_t                    i_ld_tok,
    output logic                        o_ld_ok,
    input  logic                        i_cpl_valid,
    input  pip_sbid_t                   i_cpl_sb,
    output logic                        o_cpl_take,
    // Result port to the writeback
    output pip_res_t                    o_res,
    input  logic                        i_res_credit,
    // Bus-error events of the load and store paths
    input  logic                        i_pc_we,
    input  liq_idx_t                    i_pc_idx,
    input  logic        [     XLEN-1:0] i_pc,
    input  logic                        i_lerr_valid,
    input  lsu_berr_t                   i_lerr,
    input  logic                        i_werr_valid,
    input  lsu_berr_t                   i_werr,
    output pip_buserr_t                 o_buserr,
    // Dispatch notification, commit, kill, next dispatch tag
    input  logic                        i_dmem_valid,
    input  pip_tag_t                    i_dmem_tag,
    input  logic                        i_dmem_store,
    input  logic                        i_commit_valid,
    input  pip_tag_t                    i_commit_tag,
    input  logic                        i_kill_valid,
    input  pip_tag_t                    i_kill_tag,
    input  pip_tag_t                    i_disp_tag,
    // LIQ state
    input  lsu_snap_t                   i_snap        [LIQ_DEPTH],
    input  logic        [LIQ_DEPTH-1:0] i_mem_done,
    input  logic        [LIQ_DEPTH-1:0] i_wr_wait,
    input  logic        [LIQ_DEPTH-1:0] i_ld_end,
    input  logic        [LIQ_DEPTH-1:0] i_ord_open,
    input  liq_idx_t                    i_cpl_idx,
    input  logic                        i_liq_empty,
    input  logic                        i_alloc_valid,
    // Scalar ordering handshake
    input  logic                        i_ord_valid,
    input  logic                        i_ord_store,
    input  pip_tag_t                    i_ord_tag,
    output logic                        o_ord_ready,
    // Idle
    input  logic                        i_busy,
    output logic                        o_idle
);

  pip_lsu_res u_res (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ld_tok    (i_ld_tok),
      .o_ld_ok     (o_ld_ok),
      .i_cpl_valid (i_cpl_valid),
      .i_cpl_sb    (i_cpl_sb),
      .o_cpl_take  (o_cpl_take),
      .o_res       (o_res),
      .i_res_credit(i_res_credit),
      .i_pc_we     (i_pc_we),
      .i_pc_idx    (i_pc_idx),
      .i_pc        (i_pc),
      .i_lerr_valid(i_lerr_valid),
      .i_lerr      (i_lerr),
      .i_werr_valid(i_werr_valid),
      .i_werr      (i_werr),
      .o_buserr    (o_buserr)
  );

  logic any_pend;

  pip_lsu_ord u_ord (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dmem_valid  (i_dmem_valid),
      .i_dmem_tag    (i_dmem_tag),
      .i_dmem_store  (i_dmem_store),
      .i_commit_valid(i_commit_valid),
      .i_commit_tag  (i_commit_tag),
      .i_kill_valid  (i_kill_valid),
      .i_kill_tag    (i_kill_tag),
      .i_disp_tag    (i_disp_tag),
      .i_snap        (i_snap),
      .i_mem_done    (i_mem_done),
      .i_wr_wait     (i_wr_wait),
      .i_ld_end      (i_ld_end),
      .i_ord_open    (i_ord_open),
      .i_cpl_take    (o_cpl_take),
      .i_cpl_idx     (i_cpl_idx),
      .i_ord_valid   (i_ord_valid),
      .i_ord_store   (i_ord_store),
      .i_ord_tag     (i_ord_tag),
      .o_ord_ready   (o_ord_ready),
      .o_any_pend    (any_pend)
  );

  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= !any_pend && i_liq_empty && !i_busy && !i_alloc_valid;
    end
  end

  assign o_idle = idle_r;

endmodule
