// pip_wb_retire: retirement table of the writeback, one entry per scoreboard entry.
// Allocate: i_alloc (cycle t) opens entry sb_id: tag, partial, xres flag, flags cleared.
// Update: every written token (i_wprog[c] valid, with its fflags, vxsat and xres) ORs its flags
//   into its entry at the end of its write cycle; the token with last marks the entry done and
//   leaves its xres. At most one token per entry and cycle (one source per instruction).
// Retire: when the entry at the retire pointer (reset 0, equal to the scheduler's head) is
//   done, o_retire_valid/o_retire_sb are high in that cycle (combinational from registers), the
//   entry is freed and the pointer advances. One retirement per cycle.
// Completion: o_cpl_valid/o_cpl one cycle after the retirement (registered): tag, partial,
//   OR of the instruction's fflags and vxsat, xres_valid and xres (zero unless xres_valid).
module pip_wb_retire
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Allocation broadcast of the scheduler
    input  pip_alloc_t                i_alloc,
    // Scoreboard head (checked against the retire pointer)
    input  pip_sbid_t                 i_sb_head,
    // Written tokens of the write stage
    input  pip_wprog_t                i_wprog       [NWCH],
    input  logic       [FFLAGS_W-1:0] i_fflags      [NWCH],
    input  logic       [    NWCH-1:0] i_vxsat,
    input  logic       [    XLEN-1:0] i_xres        [NWCH],
    // Retirement to the scheduler
    output logic                      o_retire_valid,
    output pip_sbid_t                 o_retire_sb,
    // Completion to the host
    output logic                      o_cpl_valid,
    output pip_cpl_t                  o_cpl
);

  if (SB_DEPTH != (1 << SB_IDX_W)) begin : gen_sb_depth_check
    $error("pip_wb_retire: SB_DEPTH must be a power of two (the retire pointer wraps)");
  end

  // Table: control state (allocated, done) is reset; the payload is loaded with enables.
  logic      [SB_DEPTH-1:0]           ent_valid_r;
  logic      [SB_DEPTH-1:0]           ent_done_r;
  pip_tag_t                           ent_tag_r     [SB_DEPTH];
  logic      [SB_DEPTH-1:0]           ent_partial_r;
  logic      [SB_DEPTH-1:0]           ent_xres_en_r;
  logic      [FFLAGS_W-1:0]           ent_fflags_r  [SB_DEPTH];
  logic      [SB_DEPTH-1:0]           ent_vxsat_r;
  logic      [    XLEN-1:0]           ent_xres_r    [SB_DEPTH];

  pip_sbid_t                          ptr_r;
  logic                               retire;

  logic      [SB_DEPTH-1:0][NWCH-1:0] match;

  assign retire = ent_valid_r[ptr_r] && ent_done_r[ptr_r];

  for (genvar e = 0; e < SB_DEPTH; e++) begin : gen_ent
    logic                alloc_hit;
    logic                retire_hit;
    logic                upd;
    logic                upd_last;
    logic [FFLAGS_W-1:0] upd_fflags;
    logic                upd_vxsat;
    logic [    XLEN-1:0] upd_xres;

    assign alloc_hit  = i_alloc.valid && (i_alloc.sb_id == SB_IDX_W'(e));
    assign retire_hit = retire && (ptr_r == SB_IDX_W'(e));

    // Tokens of this entry in this cycle (at most one, asserted): OR-select their fields.
    always_comb begin
      upd_last   = 1'b0;
      upd_fflags = '0;
      upd_vxsat  = 1'b0;
      upd_xres   = '0;
      for (int unsigned c = 0; c < NWCH; c++) begin
        match[e][c] = i_wprog[c].valid && (i_wprog[c].sb_id == SB_IDX_W'(e));
        upd_last |= match[e][c] && i_wprog[c].last;
        upd_fflags |= match[e][c] ? i_fflags[c] : '0;
        upd_vxsat |= match[e][c] && i_vxsat[c];
        upd_xres |= (match[e][c] && i_wprog[c].last) ? i_xres[c] : '0;
      end
    end

    assign upd = (match[e] != '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ent_valid_r[e] <= 1'b0;
        ent_done_r[e]  <= 1'b0;
      end else if (alloc_hit) begin
        ent_valid_r[e] <= 1'b1;
        ent_done_r[e]  <= 1'b0;
      end else if (retire_hit) begin
        ent_valid_r[e] <= 1'b0;
        ent_done_r[e]  <= 1'b0;
      end else if (upd_last) begin
        ent_done_r[e] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (alloc_hit) begin
        ent_tag_r[e]     <= i_alloc.tag;
        ent_partial_r[e] <= i_alloc.partial;
        ent_xres_en_r[e] <= i_alloc.xres;
      end
    end

    // Flags: cleared at allocation, OR-accumulated over every token of the instruction.
    always_ff @(posedge i_clk) begin
      if (alloc_hit) begin
        ent_fflags_r[e] <= '0;
        ent_vxsat_r[e]  <= 1'b0;
      end else if (upd) begin
        ent_fflags_r[e] <= ent_fflags_r[e] | upd_fflags;
        ent_vxsat_r[e]  <= ent_vxsat_r[e] | upd_vxsat;
      end
    end

    always_ff @(posedge i_clk) begin
      if (upd_last) begin
        ent_xres_r[e] <= upd_xres;
      end
    end
  end

  // Retire pointer: mirrors the scheduler's head, which advances on o_retire_valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (retire) begin
      ptr_r <= ptr_r + 1'b1;
    end
  end

  assign o_retire_valid = retire;
  assign o_retire_sb    = ptr_r;

  // Completion register
  logic     cpl_valid_r;
  pip_cpl_t cpl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else begin
      cpl_valid_r <= retire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      cpl_r.tag        <= ent_tag_r[ptr_r];
      cpl_r.partial    <= ent_partial_r[ptr_r];
      cpl_r.fflags     <= ent_fflags_r[ptr_r];
      cpl_r.vxsat      <= ent_vxsat_r[ptr_r];
      cpl_r.xres_valid <= ent_xres_en_r[ptr_r];
      cpl_r.xres       <= ent_xres_en_r[ptr_r] ? ent_xres_r[ptr_r] : '0;
    end
  end

  assign o_cpl_valid = cpl_valid_r;
  assign o_cpl       = cpl_r;

`ifndef SYNTHESIS
  a_head_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sb_head == ptr_r)
  else $error("pip_wb_retire: scoreboard head differs from the retire pointer");
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc.valid |-> !ent_valid_r[i_alloc.sb_id])
  else $error("pip_wb_retire: allocation of an entry that has not retired");
  a_alloc_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_alloc.valid))
  else $error("pip_wb_retire: allocation valid unknown");

  for (genvar c = 0; c < NWCH; c++) begin : gen_tok_check
    a_token_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wprog[c].valid |-> (ent_valid_r[i_wprog[c].sb_id] && !ent_done_r[i_wprog[c].sb_id]))
    else $error("pip_wb_retire: token on channel %0d for an entry not open", c);
  end

  for (genvar e = 0; e < SB_DEPTH; e++) begin : gen_ent_check
    a_one_token_per_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match[e]))
    else $error("pip_wb_retire: two tokens of entry %0d in one cycle", e);
  end
`endif

endmodule
