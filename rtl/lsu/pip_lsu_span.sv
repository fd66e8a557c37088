// pip_lsu_span: span step of the LSU front end. Every entry is spanned in the cycle after its
// accept (one accept per cycle at most), so the step works on its own copy of the accepted
// snapshot instead of reading the LIQ: the copy (i_alloc_snap, LIQ index i_alloc_idx) is
// loaded in every cycle with room in the LIQ (i_load, registered), and i_alloc_valid marks the
// cycle after an accept. Span: start and last byte of the span (two 64-bit adds), first page,
// offsets in page 0, pages touched, misalignment, load beat-stream parameters (n_eg, lead).
// Latency: o_span_* (combinational on registers) in the cycle after the accept, written into
// the LIQ at its end. A kill does not gate the step: the span of an entry killed in that cycle
// is written into its freed slot and never used (the slot is written again by its next
// allocation and span step).
module pip_lsu_span
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Accepted entry (cycle of the accept)
    input  logic      i_alloc_valid,
    input  logic      i_load,
    input  liq_idx_t  i_alloc_idx,
    input  lsu_snap_t i_alloc_snap,
    // Span of the entry accepted in the previous cycle
    output logic      o_span_valid,
    output liq_idx_t  o_span_idx,
    output lsu_span_t o_span
);

  logic                 sp_valid_r;
  liq_idx_t             sp_idx_r;
  /* verilator lint_off UNUSEDSIGNAL */  // struct copy: only some fields are used here
  lsu_snap_t            sp_snap_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [XLEN-1:0] sp_s;
  logic      [XLEN-1:0] sp_e;
  logic      [ LG_DB:0] sp_lead_sum;
  logic      [EG_W-1:0] sp_j0;
  logic      [EG_W-1:0] sp_j1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sp_valid_r <= 1'b0;
    else sp_valid_r <= i_alloc_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      sp_idx_r  <= i_alloc_idx;
      sp_snap_r <= i_alloc_snap;
    end
  end

  assign o_span_valid = sp_valid_r;
  assign o_span_idx = sp_idx_r;

  assign sp_s = sp_snap_r.base + XLEN'(sp_snap_r.ofs_s);
  assign sp_e = sp_snap_r.base + XLEN'(sp_snap_r.ofs_e);
  assign sp_lead_sum = (LG_DB + 1)'(sp_snap_r.base[LG_DB-1:0]) +
                       (LG_DB + 1)'(sp_snap_r.ofs_s[LG_DB-1:0]);
  assign sp_j0 = EG_W'(sp_snap_r.ofs_s >> LG_DB);
  assign sp_j1 = EG_W'(sp_snap_r.ofs_e >> LG_DB);

  always_comb begin
    o_span.two_pages = !sp_snap_r.elem && (sp_s[PAGE_OFS_W] ^ sp_e[PAGE_OFS_W]);
    o_span.vpn0      = sp_s[XLEN-1:PAGE_OFS_W];
    o_span.s_lo      = sp_s[PAGE_OFS_W-1:0];
    o_span.e_rel     = {o_span.two_pages, sp_e[PAGE_OFS_W-1:0]};
    o_span.lead      = sp_lead_sum[LG_DB];
    o_span.n_eg      = sp_snap_r.empty ? '0 : EG_W'(sp_j1 - sp_j0 + 1'b1);
    case (sp_snap_r.eew)
      2'd0:    o_span.misal = 1'b0;
      2'd1:    o_span.misal = sp_snap_r.base[0];
      2'd2:    o_span.misal = |sp_snap_r.base[1:0];
      default: o_span.misal = |sp_snap_r.base[2:0];
    endcase
    // An element access checks every element's own address (check walk).
    if (sp_snap_r.elem) o_span.misal = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> i_load)
  else $error("pip_lsu_span: accept while the LIQ is full");

  a_span_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_span_valid && !sp_snap_r.empty) |-> (sp_e - sp_s) < XLEN'(1 << PAGE_OFS_W))
  else $error("pip_lsu_span: span longer than one page");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({sp_valid_r, i_load}))
  else $error("pip_lsu_span: control state unknown");
`endif

endmodule
