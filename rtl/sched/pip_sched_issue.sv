// pip_sched_issue: in-order issue stage of the scheduler.
//
// IB handshake (i_iss_valid && o_iss_ready) in cycle t: the instruction takes the scoreboard
// tail entry (o_acc), enters a two-entry skid buffer (pip_skid) towards the units, and its
// operand ranges are computed and registered. o_iss_ready = !i_sb_full && skid free: it
// depends on registers only. From t+1 (or once older instructions have left the buffer)
// o_unit_valid (one-hot by unit) and o_iss are presented until the unit handshake; one
// instruction per cycle issues back to back while units are ready. In t+1, o_alloc is high
// and the registered ranges (o_ld_*) are loaded into the scoreboard entry at the end of t+1.
// o_stall_iss gives the exclusive issue-side stall cause of a cycle (hazard fields zero).
module pip_sched_issue
  import pip_cfg_pkg::*, pip_pkg::*, pip_sched_pkg::*;
(
    // Clock and reset
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // IB: oldest committed, resolved entry
    input  logic                                    i_iss_valid,
    input  pip_tag_t                                i_iss_tag,
    input  pip_ibent_t                              i_iss_ent,
    input  pip_vl_t                                 i_iss_vl,
    input  logic                                    i_iss_partial,
    output logic                                    o_iss_ready,
    input  logic                                    i_ib_wait,
    // Scoreboard allocation
    input  logic                                    i_sb_full,
    input  pip_sbid_t                               i_sb_tail,
    output logic                                    o_acc,                  // IB handshake
    // Units
    output logic                                    o_unit_valid [NUNITS],
    input  logic                                    i_unit_ready [NUNITS],
    output pip_iss_t                                o_iss,
    output pip_alloc_t                              o_alloc,
    // Ranges of the instruction allocated in the previous cycle (entry o_alloc.sb_id)
    output logic                                    o_ld_wr_vld,
    output pip_word_t                               o_ld_wr_lo,
    output pip_word_t                               o_ld_wr_hi,
    output logic       [NROLES-1:0]                 o_ld_rd_vld,
    output logic       [NROLES-1:0]                 o_ld_rd_ord,
    output logic       [NROLES-1:0][VRF_WORD_W-1:0] o_ld_rd_lo,
    output logic       [NROLES-1:0][VRF_WORD_W-1:0] o_ld_rd_hi,
    output logic                                    o_ld_v0_rd,
    output logic                                    o_ld_v0_wr,
    output pip_fg_k_t                               o_ld_fg_k,              // order-key shift
    // Stall cause of this cycle (issue side)
    output pip_stall_t                              o_stall_iss
);

  localparam int unsigned W = VRF_WORD_W;

  pip_dec_t                      dec;
  pip_iss_t                      iss_in;
  pip_iss_t                      iss_q;
  logic                          skid_ready;
  logic                          skid_in_valid;
  logic                          iss_valid;
  logic                          iss_take;
  logic      [NUNITS-1:0]        unit_ready;
  logic      [NUNITS-1:0]        unit_sel;
  logic                          acc;

  // Ranges of the IB entry (combinational) and their registers
  logic                          body_empty;
  logic                          wr_vld;
  pip_word_t                     wr_lo;
  pip_word_t                     wr_hi;
  logic      [NROLES-1:0]        rd_vld;
  logic      [NROLES-1:0]        rd_ord;
  logic      [NROLES-1:0][W-1:0] rd_lo;
  logic      [NROLES-1:0][W-1:0] rd_hi;
  logic                          v0_rd;
  logic                          v0_wr;
  logic                          alloc_r;
  pip_sbid_t                     alloc_sb_r;
  pip_tag_t                      alloc_tag_r;
  logic                          alloc_xres_r;
  logic                          alloc_partial_r;
  logic                          wr_vld_r;
  pip_word_t                     wr_lo_r;
  pip_word_t                     wr_hi_r;
  logic      [NROLES-1:0]        rd_vld_r;
  logic      [NROLES-1:0]        rd_ord_r;
  logic      [NROLES-1:0][W-1:0] rd_lo_r;
  logic      [NROLES-1:0][W-1:0] rd_hi_r;
  logic                          v0_rd_r;
  logic                          v0_wr_r;

  assign dec = i_iss_ent.dec;

  // Segment accesses (memory, nf != 0, not whole-register): nf + 1 field groups of 2^k words.
  // Their EGs are written or read in (EG, field) order; the scoreboard counts the pointers of
  // their write and store-data ranges in keys (the word rotated right by k bits). fg_k is the
  // one-hot key shift: k = log2(EGS) + max(0, log2 EMUL) for a segment access, else 0.
  localparam int unsigned EGS_W = $clog2(EGS_PER_REG);
  logic      [            2:0] seg_nf;
  pip_fg_k_t                   fg_k;
  pip_fg_k_t                   fg_k_r;
  logic      [$clog2(FG_KN):0] seg_k;
  assign seg_nf = ((dec.unit == UNIT_LSU) && !((dec.mem_mop == pip_isa_pkg::MOP_UNIT) &&
                   (dec.mem_umop == pip_isa_pkg::UMOP_WHOLE))) ? dec.mem_nf : 3'd0;
  always_comb begin
    if (dec.emul_vd <= 4'sd0) seg_k = ($clog2(FG_KN) + 1)'(EGS_W);
    else seg_k = ($clog2(FG_KN) + 1)'(EGS_W) + ($clog2(FG_KN) + 1)'(dec.emul_vd[1:0]);
    for (int unsigned k = 0; k < FG_KN; k++) begin
      fg_k[k] = (seg_nf == 3'd0) ? (k == 0) : (32'(seg_k) == k);
    end
  end

  // -----------------------------------------------------------------------------------------
  // IB handshake: depends on registers only (scoreboard count, skid register)
  // -----------------------------------------------------------------------------------------
  assign o_iss_ready   = !i_sb_full && skid_ready;
  assign acc           = i_iss_valid && o_iss_ready;
  assign o_acc         = acc;
  assign skid_in_valid = i_iss_valid && !i_sb_full;

  // Issue payload. A partial (trapped) instruction keeps its tail undisturbed.
  always_comb begin
    iss_in         = '0;
    iss_in.sb_id   = i_sb_tail;
    iss_in.tag     = i_iss_tag;
    iss_in.pc      = i_iss_ent.disp.pc;
    iss_in.dec     = dec;
    iss_in.opa     = i_iss_ent.disp.opa;
    iss_in.opb     = i_iss_ent.disp.opb;
    iss_in.vl      = i_iss_vl;
    iss_in.vstart  = i_iss_ent.disp.vstart;
    iss_in.vsew    = i_iss_ent.disp.vtype.vsew;
    iss_in.vlmul   = i_iss_ent.disp.vtype.vlmul;
    iss_in.vta     = i_iss_ent.disp.vtype.vta && !i_iss_partial;
    iss_in.vma     = i_iss_ent.disp.vtype.vma;
    iss_in.vxrm    = i_iss_ent.disp.vxrm;
    iss_in.frm     = i_iss_ent.disp.frm;
    iss_in.partial = i_iss_partial;
  end

  // -----------------------------------------------------------------------------------------
  // Issue buffer towards the units: the oldest instruction is on o_iss until its unit is ready
  // -----------------------------------------------------------------------------------------
  pip_skid #(
      .T(pip_iss_t)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(skid_in_valid),
      .o_ready(skid_ready),
      .i_data (iss_in),
      .o_valid(iss_valid),
      .i_ready(iss_take),
      .o_data (iss_q)
  );

  for (genvar u = 0; u < NUNITS; u++) begin : gen_unit
    assign unit_sel[u]     = iss_valid && (iss_q.dec.unit == pip_unit_e'(u));
    assign unit_ready[u]   = i_unit_ready[u];
    assign o_unit_valid[u] = unit_sel[u];
  end
  assign iss_take = |(unit_sel & unit_ready);
  assign o_iss    = iss_q;

  // -----------------------------------------------------------------------------------------
  // Operand ranges of the IB entry, registered for the scoreboard load in the next cycle
  // -----------------------------------------------------------------------------------------
  pip_sched_range u_range_wr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_check (acc),
      .i_used  (dec.vd_wr),
      .i_nonseq(1'b0),
      .i_reg   (dec.vd),
      .i_eew   (dec.eew_vd),
      .i_mask  (dec.vd_mask),
      .i_emul  (dec.emul_vd),
      .i_nf    (seg_nf),
      .i_vstart(i_iss_ent.disp.vstart),
      .i_vl    (i_iss_vl),
      .o_valid (wr_vld),
      .o_lo    (wr_lo),
      .o_hi    (wr_hi)
  );

  pip_sched_range u_range_vs2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_check (acc),
      .i_used  (dec.vs2_rd),
      .i_nonseq(dec.nonseq_vs2),
      .i_reg   (dec.vs2),
      .i_eew   (dec.eew_vs2),
      .i_mask  (dec.vs2_mask),
      .i_emul  (dec.emul_vs2),
      .i_nf    (3'd0),
      .i_vstart(i_iss_ent.disp.vstart),
      .i_vl    (i_iss_vl),
      .o_valid (rd_vld[ROLE_VS2]),
      .o_lo    (rd_lo[ROLE_VS2]),
      .o_hi    (rd_hi[ROLE_VS2])
  );

  pip_sched_range u_range_vs1 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_check (acc),
      .i_used  (dec.src1 == SRC1_VREG),
      .i_nonseq(dec.nonseq_vs1),
      .i_reg   (dec.vs1),
      .i_eew   (dec.eew_vs1),
      .i_mask  (dec.vs1_mask),
      .i_emul  (dec.emul_vs1),
      .i_nf    (3'd0),
      .i_vstart(i_iss_ent.disp.vstart),
      .i_vl    (i_iss_vl),
      .o_valid (rd_vld[ROLE_VS1]),
      .o_lo    (rd_lo[ROLE_VS1]),
      .o_hi    (rd_hi[ROLE_VS1])
  );

  pip_sched_range u_range_vs3 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_check (acc),
      .i_used  (dec.vd_rd),
      .i_nonseq(1'b0),
      .i_reg   (dec.vd),
      .i_eew   (dec.eew_vd),
      .i_mask  (dec.vd_mask),
      .i_emul  (dec.emul_vd),
      .i_nf    (seg_nf),
      .i_vstart(i_iss_ent.disp.vstart),
      .i_vl    (i_iss_vl),
      .o_valid (rd_vld[ROLE_VS3]),
      .o_lo    (rd_lo[ROLE_VS3]),
      .o_hi    (rd_hi[ROLE_VS3])
  );

  // Order of each source role; vd as a source (accumulator, store data) is read in order.
  assign rd_ord[ROLE_VS2] = !dec.nonseq_vs2;
  assign rd_ord[ROLE_VS1] = !dec.nonseq_vs1;
  assign rd_ord[ROLE_VS3] = 1'b1;

  // v0 flags: mask or carry bits are read only for body elements; a write range touches v0
  // when it starts in register 0.
  assign body_empty       = (i_iss_ent.disp.vstart >= i_iss_vl);
  assign v0_rd            = dec.v0_rd && !body_empty;
  assign v0_wr            = wr_vld && (wr_lo < W'(EGS_PER_REG));

  // Allocation broadcast valid (control)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= 1'b0;
    end else begin
      alloc_r <= acc;
    end
  end

  // Allocation and range registers, loaded on the IB handshake
  always_ff @(posedge i_clk) begin
    if (acc) begin
      alloc_sb_r      <= i_sb_tail;
      alloc_tag_r     <= i_iss_tag;
      alloc_xres_r    <= dec.xres;
      alloc_partial_r <= i_iss_partial;
      wr_vld_r        <= wr_vld;
      wr_lo_r         <= wr_lo;
      wr_hi_r         <= wr_hi;
      rd_vld_r        <= rd_vld;
      rd_ord_r        <= rd_ord;
      rd_lo_r         <= rd_lo;
      rd_hi_r         <= rd_hi;
      v0_rd_r         <= v0_rd;
      v0_wr_r         <= v0_wr;
      fg_k_r          <= fg_k;
    end
  end

  assign o_alloc.valid   = alloc_r;
  assign o_alloc.sb_id   = alloc_sb_r;
  assign o_alloc.tag     = alloc_tag_r;
  assign o_alloc.xres    = alloc_xres_r;
  assign o_alloc.partial = alloc_partial_r;
  assign o_ld_wr_vld     = wr_vld_r;
  assign o_ld_wr_lo      = wr_lo_r;
  assign o_ld_fg_k       = fg_k_r;
  assign o_ld_wr_hi      = wr_hi_r;
  assign o_ld_rd_vld     = rd_vld_r;
  assign o_ld_rd_ord     = rd_ord_r;
  assign o_ld_rd_lo      = rd_lo_r;
  assign o_ld_rd_hi      = rd_hi_r;
  assign o_ld_v0_rd      = v0_rd_r;
  assign o_ld_v0_wr      = v0_wr_r;

  // -----------------------------------------------------------------------------------------
  // Issue-side stall cause of a cycle without an IB handshake, by priority: the issue buffer
  // is full (its oldest instruction waits for its unit); no scoreboard entry; the oldest IB
  // entry waits for commit or resolution; nothing in the IB.
  // -----------------------------------------------------------------------------------------
  always_comb begin
    o_stall_iss = '0;
    if (!acc) begin
      if (!skid_ready) begin
        o_stall_iss.unit_busy = 1'b1;
      end else if (i_sb_full) begin
        o_stall_iss.sb_full = 1'b1;
      end else if (i_ib_wait) begin
        o_stall_iss.not_committed = 1'b1;
      end else begin
        o_stall_iss.ib_empty = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_unit_valid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unit_sel))
  else $error("pip_sched_issue: o_unit_valid is not one-hot");
  a_issue_unit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_valid |-> (|unit_sel))
  else $error("pip_sched_issue: issued instruction names no unit");
  a_issue_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (iss_valid && !iss_take) |=> (iss_valid && $stable(
      iss_q
  )))
  else $error("pip_sched_issue: issue changed before the unit accepted it");
  a_ib_unit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_iss_valid |-> (int'(dec.unit) < NUNITS))
  else $error("pip_sched_issue: IB entry names no unit");
  a_no_acc_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc |-> !i_sb_full)
  else $error("pip_sched_issue: allocation while the scoreboard is full");
  a_stall_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_stall_iss.unit_busy, o_stall_iss.sb_full, o_stall_iss.not_committed, o_stall_iss.ib_empty}
  ) && (acc == !(|o_stall_iss)))
  else $error("pip_sched_issue: issue stall causes not exclusive");
  a_seg_key_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (acc && seg_nf != 3'd0) |-> (int'(seg_k) < FG_KN))
  else $error("pip_sched_issue: segment access with a field group above K_MAX");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_iss_valid, i_ib_wait, unit_ready}
  ))
  else $error("pip_sched_issue: control input unknown");
`endif

endmodule
