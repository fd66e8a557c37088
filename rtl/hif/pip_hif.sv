// pip_hif: host interface and instruction buffer (specification: "Host interface" and
// "pip_hif: host interface and instruction buffer").
// The IB holds IB_DEPTH dispatched entries (dispatch record, decoded record, resolution) from
// dispatch to issue. Entries go in order to the decoder (one per cycle, record back 2 cycles
// later) and, when they are legal memory instructions, to the LSU front end (valid/ready,
// registered). Resolutions are reported to the host in order, one per cycle, from a register
// loaded the cycle after a resolution arrives. Commit (one per cycle, oldest first) and flush
// (tag and younger, one cycle) come from the host and are broadcast one cycle later on
// o_commit_* and o_kill_*. The oldest entry, once committed, is loaded into the issue register
// (valid/ready to the scheduler, in the commit cycle at the earliest) and freed at the issue
// handshake.
// Latency (no contention): dispatch t -> o_dec_valid t+1 -> decoded t+3 -> o_resol_valid t+4
// (non-memory) or o_mfe_valid t+4 (memory); commit c -> o_iss_valid c+1.
// o_disp_ready, o_resol_*, o_mfe_*, o_iss_*, broadcasts, o_mem_idle, o_quiesce_ack are flops.
module pip_hif
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_isa_pkg::*;
(
    // Clock and reset
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Host dispatch
    input  logic       i_disp_valid,
    output logic       o_disp_ready,
    input  pip_disp_t  i_disp,
    output pip_tag_t   o_disp_tag,
    // Host resolution
    output logic       o_resol_valid,
    output pip_resol_t o_resol,
    // Host commit and flush
    input  logic       i_commit_valid,
    input  logic       i_flush_valid,
    input  pip_tag_t   i_flush_tag,
    // Host status
    input  logic       i_quiesce_req,
    output logic       o_quiesce_ack,
    output logic       o_mem_idle,
    output logic       o_ib_empty,
    // Decoder
    output logic       o_dec_valid,
    output pip_tag_t   o_dec_tag,
    output pip_disp_t  o_dec_disp,
    input  logic       i_decd_valid,
    input  pip_tag_t   i_decd_tag,
    input  pip_dec_t   i_decd,
    // LSU front end
    output logic       o_mfe_valid,
    output pip_tag_t   o_mfe_tag,
    output pip_ibent_t o_mfe_ent,
    input  logic       i_mfe_ready,
    input  logic       i_mres_valid,
    input  pip_resol_t i_mres,
    // Broadcasts
    output logic       o_commit_valid,
    output pip_tag_t   o_commit_tag,
    output logic       o_kill_valid,
    output pip_tag_t   o_kill_tag,
    // Issue to the scheduler
    output logic       o_iss_valid,
    output pip_tag_t   o_iss_tag,
    output pip_ibent_t o_iss_ent,
    output pip_vl_t    o_iss_vl,
    output logic       o_iss_partial,
    input  logic       i_iss_ready,
    output logic       o_ib_wait,
    // Status inputs
    input  logic       i_vrf_init_done,
    input  logic       i_sb_empty,
    input  logic       i_lsu_idle
);

  localparam int unsigned N = IB_DEPTH;
  localparam int unsigned IDX_W = IB_IDX_W;

  if (N < 2 || N != (1 << IDX_W)) begin : gen_depth_check
    $error("pip_hif: IB_DEPTH must be a power of two, at least 2");
  end
  if (SB_DEPTH > IB_DEPTH) begin : gen_sb_check
    $error("pip_hif: SB_DEPTH must not exceed IB_DEPTH (tags in flight must be unique)");
  end

  // ---------------------------------------------------------------------------------------
  // Pointers, commit and flush decisions
  // ---------------------------------------------------------------------------------------
  pip_tag_t free_p;
  pip_tag_t commit_p;
  pip_tag_t resol_p;
  pip_tag_t mfe_p;
  pip_tag_t dec_p;
  pip_tag_t tail_p;
  pip_tag_t commit_nxt;
  pip_tag_t occ_nxt;
  logic     commit_ok;
  logic     flush_ok;
  logic     alloc;
  logic     iss_take;
  logic     dec_send;
  logic     mfe_adv;
  logic     resol_load;
  logic     commit_ill;

  pip_hif_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (alloc),
      .i_free         (iss_take),
      .i_dec_adv      (dec_send),
      .i_mfe_adv      (mfe_adv),
      .i_resol_adv    (resol_load),
      .i_commit_ill   (commit_ill),
      .i_commit_valid (i_commit_valid),
      .i_flush_valid  (i_flush_valid),
      .i_flush_tag    (i_flush_tag),
      .o_commit_ok    (commit_ok),
      .o_flush_ok     (flush_ok),
      .o_commit_nxt   (commit_nxt),
      .o_free         (free_p),
      .o_commit       (commit_p),
      .o_resol        (resol_p),
      .o_mfe          (mfe_p),
      .o_dec          (dec_p),
      .o_tail         (tail_p),
      .o_occupancy_nxt(occ_nxt)
  );

  // Killed by the flush of this cycle: the flushed tag or younger (distances from free).
  pip_tag_t d_flush;
  assign d_flush = i_flush_tag - free_p;
  function automatic logic killed(pip_tag_t tag);
    return flush_ok && ((tag - free_p) >= d_flush);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  logic            [      N-1:0] ent_valid_r;
  logic            [      N-1:0] ent_wrap_r;
  logic            [      N-1:0] ent_mem_r;  // LOAD-FP / STORE-FP major opcode
  logic            [      N-1:0] ent_decoded_r;
  logic            [      N-1:0] ent_ill_r;  // decoded as illegal
  logic            [      N-1:0] ent_at_lsu_r;  // taken by the LSU front end
  logic            [      N-1:0] ent_resolved_r;
  // Entry records are packed arrays: per-entry registers read through a multiplexer (an
  // unpacked array of this size would be inferred as a memory over the flow's limit).
  pip_disp_t       [      N-1:0] ent_disp_r;
  pip_dec_t        [      N-1:0] ent_dec_r;
  pip_resol_kind_e               ent_kind_r                                    [N];
  logic            [CAUSE_W-1:0] ent_cause_r                                   [N];
  logic            [   XLEN-1:0] ent_tval_r                                    [N];
  pip_vl_t                       ent_elem_r                                    [N];
  logic            [      N-1:0] ent_kill;

  for (genvar g = 0; g < N; g++) begin : gen_kill
    assign ent_kill[g] = ent_valid_r[g] && killed({ent_wrap_r[g], IDX_W'(g)});
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------------------
  logic disp_ready_r;
  logic disp_fire;
  logic disp_is_mem;

  assign disp_fire   = i_disp_valid && disp_ready_r;
  assign alloc       = disp_fire && !flush_ok;  // a dispatch in a flush cycle is killed
  assign disp_is_mem = (i_disp.insn[6:0] == OPC_LOAD_FP) || (i_disp.insn[6:0] == OPC_STORE_FP);

  // ---------------------------------------------------------------------------------------
  // Decoder feed and returning records
  // ---------------------------------------------------------------------------------------
  logic      [IDX_W-1:0] di;
  logic                  decd_take;  // record written into its entry
  logic                  decd_final;  // and it resolves the entry (not a legal memory instruction)
  logic      [     31:0] decd_insn;
  pip_vl_t               decd_vstart;

  // The entry at dec is always the one dispatched in the previous cycle (dec lags tail by at
  // most one entry, see the specification's "Decode feed"), so the feed is a register loaded
  // at each dispatch, not a read of the entries.
  pip_disp_t             dec_disp_r;
  logic                  snd1_r;  // a record was sent one cycle ago
  logic                  snd2_r;  // two cycles ago: its decoded record returns now
  logic      [     31:0] snd1_insn_r;
  logic      [     31:0] snd2_insn_r;
  pip_vl_t               snd1_vstart_r;
  pip_vl_t               snd2_vstart_r;

  assign dec_send    = (dec_p != tail_p);
  assign o_dec_valid = dec_send;
  assign o_dec_tag   = dec_p;
  assign o_dec_disp  = dec_disp_r;

  always_ff @(posedge i_clk) begin
    if (disp_fire) begin
      dec_disp_r <= i_disp;
    end
  end

  // Delay line of the sent record's instruction bits and vstart, aligned with the decoder's two
  // cycles: the trap resolution of an illegal instruction reads them here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snd1_r <= 1'b0;
      snd2_r <= 1'b0;
    end else begin
      snd1_r <= dec_send;
      snd2_r <= snd1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_send) begin
      snd1_insn_r   <= dec_disp_r.insn;
      snd1_vstart_r <= dec_disp_r.vstart;
    end
    if (snd1_r) begin
      snd2_insn_r   <= snd1_insn_r;
      snd2_vstart_r <= snd1_vstart_r;
    end
  end

  assign di = i_decd_tag[IDX_W-1:0];
  assign decd_insn = snd2_insn_r;
  assign decd_vstart = snd2_vstart_r;
  // Only a record of a live entry that was sent and is not yet decoded is taken: records of
  // killed entries (returning in the flush cycle or later) are dropped, also after their tag
  // has been dispatched again, because the new entry is sent only after the flush.
  assign decd_take = i_decd_valid && ent_valid_r[di] && (ent_wrap_r[di] == i_decd_tag[IDX_W]) &&
      ((i_decd_tag - free_p) < (dec_p - free_p)) && !ent_decoded_r[di];
  assign decd_final = decd_take && !(i_decd.legal && i_decd.unit == UNIT_LSU);

  // Resolution given by the decoder.
  pip_resol_kind_e               decd_kind;
  logic            [CAUSE_W-1:0] decd_cause;
  logic            [   XLEN-1:0] decd_tval;
  pip_vl_t                       decd_elem;
  assign decd_kind  = i_decd.legal ? RESOL_OK : RESOL_TRAP;
  assign decd_cause = i_decd.legal ? '0 : CAUSE_ILLEGAL_INSN;
  assign decd_tval  = i_decd.legal ? '0 : XLEN'(decd_insn);
  assign decd_elem  = i_decd.legal ? '0 : decd_vstart;

  // ---------------------------------------------------------------------------------------
  // LSU resolutions
  // ---------------------------------------------------------------------------------------
  logic [IDX_W-1:0] mi;
  logic mres_take;
  assign mi = i_mres.tag[IDX_W-1:0];
  assign mres_take = i_mres_valid && ent_valid_r[mi] && (ent_wrap_r[mi] == i_mres.tag[IDX_W]) &&
      ent_at_lsu_r[mi] && !ent_resolved_r[mi];

  // ---------------------------------------------------------------------------------------
  // LSU front-end walk: decoded entries in order; legal memory entries go to the register.
  // ---------------------------------------------------------------------------------------
  logic       [IDX_W-1:0] mfi;
  logic                   mfe_decoded;
  pip_dec_t               mfe_rec;
  logic                   mfe_is_mem;
  logic                   mfe_load;
  logic                   mfe_vld_r;
  pip_tag_t               mfe_tag_r;
  pip_ibent_t             mfe_ent_r;
  logic                   mfe_take;

  assign mfi = mfe_p[IDX_W-1:0];
  // The record returning in this cycle counts as decoded (bypass).
  assign mfe_decoded = (mfe_p != dec_p) && (ent_decoded_r[mfi] || (decd_take && di == mfi));
  assign mfe_rec = ent_decoded_r[mfi] ? ent_dec_r[mfi] : i_decd;
  assign mfe_is_mem = mfe_rec.legal && (mfe_rec.unit == UNIT_LSU);
  assign mfe_take = mfe_vld_r && i_mfe_ready;
  assign mfe_adv = mfe_decoded && !killed(mfe_p) && (!mfe_is_mem || !mfe_vld_r || i_mfe_ready);
  assign mfe_load = mfe_adv && mfe_is_mem;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mfe_vld_r <= 1'b0;
    end else begin
      mfe_vld_r <= mfe_load || (mfe_vld_r && !i_mfe_ready && !killed(mfe_tag_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (mfe_load) begin
      mfe_tag_r      <= mfe_p;
      mfe_ent_r.disp <= ent_disp_r[mfi];
      mfe_ent_r.dec  <= mfe_rec;
    end
  end

  assign o_mfe_valid = mfe_vld_r;
  assign o_mfe_tag   = mfe_tag_r;
  assign o_mfe_ent   = mfe_ent_r;

  // ---------------------------------------------------------------------------------------
  // Resolution walk and the host resolution register
  // ---------------------------------------------------------------------------------------
  logic       [IDX_W-1:0] ri;
  logic                   byp_dec;
  logic                   byp_mres;
  logic                   resol_vld_r;
  pip_resol_t             resol_r;

  assign ri = resol_p[IDX_W-1:0];
  assign byp_dec = decd_final && (di == ri);
  assign byp_mres = mres_take && (mi == ri);
  assign resol_load = (resol_p != dec_p) && (ent_resolved_r[ri] || byp_dec || byp_mres) && !killed(
      resol_p
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resol_vld_r <= 1'b0;
    end else begin
      resol_vld_r <= resol_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resol_load) begin
      resol_r.tag <= resol_p;
      if (ent_resolved_r[ri]) begin
        resol_r.kind  <= ent_kind_r[ri];
        resol_r.cause <= ent_cause_r[ri];
        resol_r.tval  <= ent_tval_r[ri];
        resol_r.elem  <= ent_elem_r[ri];
      end else if (byp_dec) begin
        resol_r.kind  <= decd_kind;
        resol_r.cause <= decd_cause;
        resol_r.tval  <= decd_tval;
        resol_r.elem  <= decd_elem;
      end else begin
        resol_r.kind  <= i_mres.kind;
        resol_r.cause <= i_mres.cause;
        resol_r.tval  <= i_mres.tval;
        resol_r.elem  <= i_mres.elem;
      end
    end
  end

  assign o_resol_valid = resol_vld_r;
  assign o_resol       = resol_r;

  // ---------------------------------------------------------------------------------------
  // Commit check, issue register
  // ---------------------------------------------------------------------------------------
  pip_tag_t               iss_ptr;
  logic       [IDX_W-1:0] ii;
  logic                   iss_load;
  logic                   iss_vld_r;
  pip_tag_t               iss_tag_r;
  pip_ibent_t             iss_ent_r;
  pip_vl_t                iss_vl_r;
  logic                   iss_partial_r;

  assign commit_ill = ent_ill_r[commit_p[IDX_W-1:0]];
  assign iss_ptr    = free_p + pip_tag_t'(iss_vld_r);
  assign ii         = iss_ptr[IDX_W-1:0];
  assign iss_take   = iss_vld_r && i_iss_ready;
  // The entry at iss_ptr is committed, or is committed in this cycle (commit bypass).
  assign iss_load   = (iss_ptr != commit_nxt) && (!iss_vld_r || i_iss_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_vld_r <= 1'b0;
    end else begin
      iss_vld_r <= iss_load || (iss_vld_r && !i_iss_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (iss_load) begin
      iss_tag_r      <= iss_ptr;
      iss_ent_r.disp <= ent_disp_r[ii];
      iss_ent_r.dec  <= ent_dec_r[ii];
      iss_vl_r       <= (ent_kind_r[ii] == RESOL_OK) ? ent_dec_r[ii].evl : ent_elem_r[ii];
      iss_partial_r  <= (ent_kind_r[ii] == RESOL_TRAP);
    end
  end

  assign o_iss_valid   = iss_vld_r;
  assign o_iss_tag     = iss_tag_r;
  assign o_iss_ent     = iss_ent_r;
  assign o_iss_vl      = iss_vl_r;
  assign o_iss_partial = iss_partial_r;
  assign o_ib_wait     = !iss_vld_r && (tail_p != free_p);
  // No entry, dispatched to issued (the lane clock gates): a compare of two pointer flops.
  assign o_ib_empty    = (tail_p == free_p);

  // ---------------------------------------------------------------------------------------
  // Entry state updates
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r    <= '0;
      ent_wrap_r     <= '0;
      ent_mem_r      <= '0;
      ent_decoded_r  <= '0;
      ent_ill_r      <= '0;
      ent_at_lsu_r   <= '0;
      ent_resolved_r <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc && tail_p[IDX_W-1:0] == IDX_W'(e)) begin
          ent_valid_r[e]    <= 1'b1;
          ent_wrap_r[e]     <= tail_p[IDX_W];
          ent_mem_r[e]      <= disp_is_mem;
          ent_decoded_r[e]  <= 1'b0;
          ent_ill_r[e]      <= 1'b0;
          ent_at_lsu_r[e]   <= 1'b0;
          ent_resolved_r[e] <= 1'b0;
        end else begin
          if (ent_kill[e] || (iss_take && free_p[IDX_W-1:0] == IDX_W'(e))) ent_valid_r[e] <= 1'b0;
          if (decd_take && di == IDX_W'(e)) begin
            ent_decoded_r[e] <= 1'b1;
            ent_ill_r[e]     <= !i_decd.legal;
          end
          if (mfe_take && mfe_tag_r[IDX_W-1:0] == IDX_W'(e)) ent_at_lsu_r[e] <= 1'b1;
          if ((decd_final && di == IDX_W'(e)) || (mres_take && mi == IDX_W'(e))) begin
            ent_resolved_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  // Payloads: datapath flops, written before they are read.
  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (disp_fire && tail_p[IDX_W-1:0] == IDX_W'(e)) ent_disp_r[e] <= i_disp;
      if (decd_take && di == IDX_W'(e)) ent_dec_r[e] <= i_decd;
      if (decd_final && di == IDX_W'(e)) begin
        ent_kind_r[e]  <= decd_kind;
        ent_cause_r[e] <= decd_cause;
        ent_tval_r[e]  <= decd_tval;
        ent_elem_r[e]  <= decd_elem;
      end else if (mres_take && mi == IDX_W'(e)) begin
        ent_kind_r[e]  <= i_mres.kind;
        ent_cause_r[e] <= i_mres.cause;
        ent_tval_r[e]  <= i_mres.tval;
        ent_elem_r[e]  <= i_mres.elem;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Broadcasts, dispatch ready, memory idle, quiesce
  // ---------------------------------------------------------------------------------------
  logic     commit_vld_r;
  pip_tag_t commit_tag_r;
  logic     kill_vld_r;
  pip_tag_t kill_tag_r;
  logic     mem_idle_r;
  logic     quiesce_ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_vld_r  <= 1'b0;
      kill_vld_r    <= 1'b0;
      disp_ready_r  <= 1'b0;
      mem_idle_r    <= 1'b0;
      quiesce_ack_r <= 1'b0;
    end else begin
      commit_vld_r <= commit_ok;
      kill_vld_r <= flush_ok;
      disp_ready_r <= (occ_nxt != pip_tag_t'(N)) && i_vrf_init_done && !i_quiesce_req;
      mem_idle_r <= !(|(ent_valid_r & ent_mem_r)) && !(disp_fire && disp_is_mem) && i_lsu_idle;
      // A dispatch accepted in this cycle is not in the IB yet: it keeps the acknowledge low.
      quiesce_ack_r <= i_quiesce_req && (tail_p == free_p) && !disp_fire && i_sb_empty &&
          i_lsu_idle;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_ok) commit_tag_r <= commit_p;
    if (flush_ok) kill_tag_r <= i_flush_tag;
  end

  assign o_disp_ready   = disp_ready_r;
  assign o_disp_tag     = tail_p;
  assign o_commit_valid = commit_vld_r;
  assign o_commit_tag   = commit_tag_r;
  assign o_kill_valid   = kill_vld_r;
  assign o_kill_tag     = kill_tag_r;
  assign o_mem_idle     = mem_idle_r;
  assign o_quiesce_ack  = quiesce_ack_r;

`ifndef SYNTHESIS
  a_decd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_decd_valid && ent_valid_r[di] && (ent_wrap_r[di] == i_decd_tag[IDX_W]) &&
     ((i_decd_tag - free_p) < (dec_p - free_p))) |-> !ent_decoded_r[di])
  else $error("pip_hif: second decoder record for an entry");
  // The decode feed: dec at most one entry behind tail, and the entry it sends is the one
  // dispatched in the previous cycle; a record returns two cycles after its send.
  logic     chk_disp_r;
  pip_tag_t chk_snd1_tag_r;
  pip_tag_t chk_snd2_tag_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_disp_r <= 1'b0;
    end else begin
      chk_disp_r <= disp_fire;
    end
  end
  always_ff @(posedge i_clk) begin
    chk_snd1_tag_r <= dec_p;
    chk_snd2_tag_r <= chk_snd1_tag_r;
  end
  a_dec_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((tail_p - dec_p) <= pip_tag_t'(1)) && (!dec_send || chk_disp_r))
  else $error("pip_hif: decode feed more than one entry behind the dispatch");
  a_dec_disp_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_send |-> (dec_disp_r == ent_disp_r[dec_p[IDX_W-1:0]]))
  else $error("pip_hif: decode feed register differs from the entry it sends");
  // The decoder drops records of killed entries, but never delays one.
  a_decd_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_decd_valid || (snd2_r && (i_decd_tag == chk_snd2_tag_r)))
  else $error("pip_hif: decoder record not two cycles after its send");
  a_decd_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decd_take |-> ((snd2_insn_r == ent_disp_r[di].insn) &&
                   (snd2_vstart_r == ent_disp_r[di].vstart)))
  else $error("pip_hif: delayed instruction bits differ from the decoded entry");
  a_mres_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mres_valid && ent_valid_r[mi] && (ent_wrap_r[mi] == i_mres.tag[IDX_W])) |->
    (ent_at_lsu_r[mi] && !ent_resolved_r[mi]))
  else $error("pip_hif: LSU resolution of an entry not at the LSU or already resolved");
  a_mfe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mfe_vld_r && !i_mfe_ready && !killed(
      mfe_tag_r
  )) |=> (mfe_vld_r && $stable(
      mfe_tag_r
  ) && $stable(
      mfe_ent_r
  )))
  else $error("pip_hif: LSU front-end offer changed before it was taken");
  a_iss_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (iss_vld_r && !i_iss_ready) |=>
    (iss_vld_r && $stable(
      iss_tag_r
  ) && $stable(
      iss_ent_r
  ) && $stable(
      iss_vl_r
  ) && $stable(
      iss_partial_r
  )))
  else $error("pip_hif: issue offer changed before it was taken");
  a_iss_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_vld_r |-> (iss_tag_r == free_p))
  else $error("pip_hif: issue register does not hold the oldest entry");
  a_iss_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    iss_load |-> (ent_valid_r[ii] && ent_resolved_r[ii] && !ent_ill_r[ii]))
  else $error("pip_hif: issue of an unresolved or illegal entry");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_disp_valid,
        i_commit_valid,
        i_flush_valid,
        i_decd_valid,
        i_mfe_ready,
        i_mres_valid,
        i_iss_ready,
        i_quiesce_req,
        i_vrf_init_done,
        i_sb_empty,
        i_lsu_idle
      }
  ))
  else $error("pip_hif: control input unknown");
`endif

endmodule : pip_hif
