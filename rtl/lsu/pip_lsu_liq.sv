// pip_lsu_liq: LSU instruction queue. A circular buffer of LIQ_DEPTH memory instructions in
// program order: allocated at the tail by the front end, freed in order at the head when done
// and memory done (a store completes before its write responses and stays until they are in).
// Holds each instruction's snapshot, span and page translations, its resolved vl, the
// scoreboard entry it was issued with, its status bits, its count of outstanding AXI transfers
// and its row of the ordering matrix (older overlapping accesses of the other kind; an element
// access overlaps every access). Commit (i_commit_*) marks entries committed and advances the
// next-commit tag; a kill (i_kill_*) removes the killed suffix of uncommitted entries in its
// own cycle (o_kill_vec, o_new_tail are combinational in that cycle). All other outputs are
// registered state, except o_walk_done, o_mem_done, o_wr_wait, o_ld_end, o_ord_open,
// o_dep_clear and o_issued (one level of logic on registers). o_ld_end marks each load once, in
// its ordering end: the first cycle in which it is memory done or done.
// Events of cycle t (span, translation, ordering, walks, burst counts, done) are visible from
// t+1. One entry is freed per cycle at most.
module pip_lsu_liq
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,
    // Commit and kill broadcasts
    input logic i_commit_valid,
    input pip_tag_t i_commit_tag,
    input logic i_kill_valid,
    input pip_tag_t i_kill_tag,
    // Allocation by the front end
    input logic i_alloc_valid,
    input lsu_snap_t i_alloc_snap,
    // Front-end results
    input logic i_span_valid,
    input liq_idx_t i_span_idx,
    input lsu_span_t i_span,
    input logic i_pg_valid,
    input liq_idx_t i_pg_idx,
    input logic i_pg_sel,
    input lsu_page_t i_pg,
    input logic i_chk_valid,
    input liq_idx_t i_chk_idx,
    input logic [LIQ_DEPTH-1:0] i_chk_sel,  // one-hot of i_chk_idx (the row's fields)
    input logic i_rvl_valid,
    input liq_idx_t i_rvl_idx,
    input pip_vl_t i_rvl,
    // Issue: the entry at the issue pointer is issued
    input logic i_iss_fire,
    input pip_tag_t i_iss_tag,
    input pip_sbid_t i_iss_sb,
    output liq_idx_t o_iss_idx,
    // Walk done, burst counts and done: [0] load path, [1] store path
    input logic i_walk_valid[2],
    input liq_idx_t i_walk_idx[2],
    input logic i_inc_valid[2],
    input liq_idx_t i_inc_idx[2],
    input logic i_dec_valid[2],
    input liq_idx_t i_dec_idx[2],
    input logic i_done_valid[2],
    input liq_idx_t i_done_idx[2],
    // Entry state
    output lsu_snap_t o_snap[LIQ_DEPTH],
    output lsu_span_t o_span[LIQ_DEPTH],
    output lsu_page_t o_page[LIQ_DEPTH][2],
    output pip_vl_t o_res_vl[LIQ_DEPTH],
    output pip_sbid_t o_sb[LIQ_DEPTH],
    output logic [LIQ_DEPTH-1:0] o_issued,
    output logic [LIQ_DEPTH-1:0] o_valid,
    output logic [LIQ_DEPTH-1:0] o_spanned,
    output logic [LIQ_DEPTH-1:0] o_xlated,
    output logic [LIQ_DEPTH-1:0] o_ordered,
    output logic [LIQ_DEPTH-1:0] o_resolved,
    output logic [LIQ_DEPTH-1:0] o_committed,
    output logic [LIQ_DEPTH-1:0] o_walk_done,
    output logic [LIQ_DEPTH-1:0] o_mem_done,
    output logic [LIQ_DEPTH-1:0] o_wr_wait,  // completed store, write responses outstanding
    output logic [LIQ_DEPTH-1:0] o_ld_end,  // load whose ordering end is in this cycle
    output logic [LIQ_DEPTH-1:0] o_ord_open,  // ordering end or completion still to come
    output logic [LIQ_DEPTH-1:0] o_dep_clear,
    // Pointers and kill
    output liq_ptr_t o_head,
    output liq_ptr_t o_tail,
    output logic o_full,
    output logic o_empty,
    output logic o_kill,
    output logic [LIQ_DEPTH-1:0] o_kill_vec,
    output liq_ptr_t o_new_tail,
    output pip_tag_t o_cn
);

  localparam int unsigned D = LIQ_DEPTH;
  localparam int unsigned CNT_W = $clog2(D + 1);

  if (D != (1 << LIQ_W)) begin : gen_depth_check
    $error("pip_lsu_liq: LIQ_DEPTH must be a power of two");
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  lsu_snap_t                    snap_r        [D];
  lsu_span_t                    span_r        [D];
  lsu_page_t                    page_r        [D] [2];
  pip_vl_t                      res_vl_r      [D];
  pip_sbid_t                    sb_r          [D];
  logic      [    D-1:0]        valid_r;
  logic      [    D-1:0]        spanned_r;
  logic      [    D-1:0][  1:0] pg_done_r;
  logic      [    D-1:0]        ordered_r;
  logic      [    D-1:0]        resolved_r;
  logic      [    D-1:0]        committed_r;
  logic      [    D-1:0]        walk_r;
  logic      [    D-1:0]        done_r;
  logic      [    D-1:0]        ord_end_r;
  logic      [OUT_W-1:0]        out_r         [D];
  logic      [    D-1:0][D-1:0] dep_r;
  liq_ptr_t                     head_r;
  liq_ptr_t                     tail_r;
  liq_ptr_t                     iss_r;
  pip_tag_t                     cn_r;

  liq_idx_t                     head_idx;
  liq_idx_t                     tail_idx;
  logic                         free_head;
  logic      [    D-1:0]        committed_eff;
  pip_tag_t                     cn_eff;
  logic      [    D-1:0]        kill_vec;
  logic      [    D-1:0]        survive;
  logic      [CNT_W-1:0]        n_survive;

  assign head_idx  = head_r[LIQ_W-1:0];
  assign tail_idx  = tail_r[LIQ_W-1:0];
  assign o_head    = head_r;
  assign o_tail    = tail_r;
  assign o_full    = (head_r[LIQ_W] != tail_r[LIQ_W]) && (head_idx == tail_idx);
  assign o_empty   = head_r == tail_r;
  assign o_iss_idx = iss_r[LIQ_W-1:0];
  assign o_cn      = cn_r;

  // ---------------------------------------------------------------------------------------
  // Commit and kill (the commit of the same cycle applies first)
  // ---------------------------------------------------------------------------------------
  assign cn_eff    = i_commit_valid ? pip_tag_t'(i_commit_tag + 1'b1) : cn_r;

  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      committed_eff[i] = committed_r[i] ||
          (i_commit_valid && valid_r[i] && (snap_r[i].tag == i_commit_tag));
      // An entry committed in this cycle is older than the killed tag: committed_r suffices.
      kill_vec[i] = i_kill_valid && valid_r[i] && !committed_r[i] &&
          tag_killed(snap_r[i].tag, i_kill_tag);
    end
  end

  assign survive = valid_r & ~kill_vec;

  pip_popcount #(
      .WIDTH(D)
  ) u_survive_cnt (
      .i_data (survive),
      .o_count(n_survive)
  );

  assign o_kill = i_kill_valid && (|kill_vec);
  assign o_kill_vec = kill_vec;
  assign o_new_tail = head_r + liq_ptr_t'(n_survive);

  // ---------------------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------------------
  // A load may finish in the back end (zero beats of pages that are not accessed) before the
  // AR walk has passed it; it is freed only after its walk, so the walk never meets a freed
  // entry. A store completes when its last W beat is sent, before its write responses: it is
  // freed only when none of its transfers is outstanding, so its column of the ordering
  // matrix and the write table's LIQ index stay valid until its last B response is counted.
  // A load's bus-error check ends before the load is done (its last op waits for the check),
  // so the entry a check reads is never freed under it.
  assign free_head  = valid_r[head_idx] && done_r[head_idx] && walk_r[head_idx] &&
                      (out_r[head_idx] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      iss_r  <= '0;
      cn_r   <= '0;
    end else begin
      if (free_head) head_r <= head_r + 1'b1;
      if (o_kill) tail_r <= o_new_tail;
      else if (i_alloc_valid) tail_r <= tail_r + 1'b1;
      if (i_iss_fire) iss_r <= iss_r + 1'b1;
      cn_r <= cn_eff;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entry fields (datapath: loaded by their events, no reset)
  // ---------------------------------------------------------------------------------------
  // The snapshot is written into the free slot at the tail in every cycle with room (a
  // registered enable), so neither the accept handshake nor a kill of the offered entry (a
  // tag compare on i_kill_tag) reaches the enables of the snapshot registers; the slot
  // becomes an entry when i_alloc_valid sets its valid bit.
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < D; i++) begin
      if (!o_full && (tail_idx == liq_idx_t'(i))) snap_r[i] <= i_alloc_snap;
      if (i_span_valid && (i_span_idx == liq_idx_t'(i))) span_r[i] <= i_span;
      if (i_rvl_valid && (i_rvl_idx == liq_idx_t'(i))) res_vl_r[i] <= i_rvl;
      if (i_iss_fire && (o_iss_idx == liq_idx_t'(i))) sb_r[i] <= i_iss_sb;
      for (int unsigned p = 0; p < 2; p++) begin
        if (i_pg_valid && (i_pg_idx == liq_idx_t'(i)) && (i_pg_sel == p[0])) begin
          page_r[i][p] <= i_pg;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status bits and outstanding-burst counters
  // ---------------------------------------------------------------------------------------
  // Up to two increments (AR, AW) and two decrements (last R beat, B) per entry and cycle.
  // The counts out +- 1 and out +- 2 are formed from the registers and the net change of the
  // cycle selects one, so the late events (the AR issue depends on the kill decision of the
  // cycle) pass one select instead of four adders in series.
  logic [OUT_W-1:0] out_cnt[D];

  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      logic [1:0] n_up;
      logic [1:0] n_dn;
      n_up = 2'(i_inc_valid[0] && (i_inc_idx[0] == liq_idx_t'(i))) +
             2'(i_inc_valid[1] && (i_inc_idx[1] == liq_idx_t'(i)));
      n_dn = 2'(i_dec_valid[0] && (i_dec_idx[0] == liq_idx_t'(i))) +
             2'(i_dec_valid[1] && (i_dec_idx[1] == liq_idx_t'(i)));
      case ({
        n_up, n_dn
      })
        4'b10_00:           out_cnt[i] = out_r[i] + OUT_W'(2);
        4'b01_00, 4'b10_01: out_cnt[i] = out_r[i] + OUT_W'(1);
        4'b00_01, 4'b01_10: out_cnt[i] = out_r[i] - OUT_W'(1);
        4'b00_10:           out_cnt[i] = out_r[i] - OUT_W'(2);
        default:            out_cnt[i] = out_r[i];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      spanned_r   <= '0;
      pg_done_r   <= '0;
      ordered_r   <= '0;
      resolved_r  <= '0;
      committed_r <= '0;
      walk_r      <= '0;
      done_r      <= '0;
      ord_end_r   <= '0;
      for (int unsigned i = 0; i < D; i++) out_r[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < D; i++) begin
        logic alloc_i;
        logic [OUT_W-1:0] cnt;
        alloc_i = i_alloc_valid && (tail_idx == liq_idx_t'(i));
        cnt = out_cnt[i];
        if (alloc_i) begin
          valid_r[i]     <= 1'b1;
          spanned_r[i]   <= 1'b0;
          pg_done_r[i]   <= '0;
          ordered_r[i]   <= 1'b0;
          resolved_r[i]  <= 1'b0;
          committed_r[i] <= 1'b0;
          walk_r[i]      <= 1'b0;
          done_r[i]      <= 1'b0;
          ord_end_r[i]   <= 1'b0;
          out_r[i]       <= '0;
        end else if (kill_vec[i] || (free_head && (head_idx == liq_idx_t'(i)))) begin
          valid_r[i] <= 1'b0;
          done_r[i]  <= 1'b0;
        end else begin
          committed_r[i] <= committed_eff[i];
          out_r[i]       <= cnt;
          if (i_span_valid && (i_span_idx == liq_idx_t'(i))) spanned_r[i] <= 1'b1;
          if (i_pg_valid && (i_pg_idx == liq_idx_t'(i))) pg_done_r[i][i_pg_sel] <= 1'b1;
          if (i_chk_valid && (i_chk_idx == liq_idx_t'(i))) ordered_r[i] <= 1'b1;
          if (i_rvl_valid && (i_rvl_idx == liq_idx_t'(i))) resolved_r[i] <= 1'b1;
          if (o_ld_end[i]) ord_end_r[i] <= 1'b1;
          for (int unsigned s = 0; s < 2; s++) begin
            if (i_walk_valid[s] && (i_walk_idx[s] == liq_idx_t'(i))) walk_r[i] <= 1'b1;
            if (i_done_valid[s] && (i_done_idx[s] == liq_idx_t'(i))) done_r[i] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Derived status
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      logic no_req;
      no_req = snap_r[i].empty || span_r[i].misal || snap_r[i].elem;
      o_xlated[i] = spanned_r[i] &&
          (no_req || (pg_done_r[i][0] && (!span_r[i].two_pages || pg_done_r[i][1])));
      o_walk_done[i] = valid_r[i] && walk_r[i];
      o_mem_done[i] = valid_r[i] && walk_r[i] && (out_r[i] == '0);
      o_wr_wait[i] = valid_r[i] && snap_r[i].store && done_r[i] && (out_r[i] != '0);
    end
  end

  // Ordering end of a load: the tag table of the scalar ordering handshake takes the load's tag
  // out in this cycle, once, while the tag still names this load. The entry can stay after the
  // load's completion (behind an older entry), when the host may dispatch the tag again, so a
  // level (memory done) would clear the new instruction's bit. A load can be done before it is
  // memory done (remaining pages not accessed, the AR walk not yet past it): the first of the
  // two ends it. o_ord_open (for the assertions of the tag table): the entry's ordering end, or
  // a store's completion, is still to come.
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      o_ld_end[i] = valid_r[i] && !snap_r[i].store && (o_mem_done[i] || done_r[i]) && !ord_end_r[i];
      o_ord_open[i] = valid_r[i] && (snap_r[i].store ? !done_r[i] : !ord_end_r[i]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      o_dep_clear[i] = !(|(dep_r[i] & ~o_mem_done));
    end
  end

  // Issued: between the head and the issue pointer.
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      o_issued[i] = liq_ptr_t'(liq_idx_t'(liq_idx_t'(i) - head_idx)) < liq_dist(iss_r, head_r);
    end
  end

  for (genvar i = 0; i < D; i++) begin : gen_out
    assign o_snap[i]    = snap_r[i];
    assign o_res_vl[i]  = res_vl_r[i];
    assign o_sb[i]      = sb_r[i];
    assign o_span[i]    = span_r[i];
    assign o_page[i][0] = page_r[i][0];
    assign o_page[i][1] = page_r[i][1];
  end
  assign o_valid     = valid_r;
  assign o_spanned   = spanned_r;
  assign o_ordered   = ordered_r;
  assign o_resolved  = resolved_r;
  assign o_committed = committed_r;

  // ---------------------------------------------------------------------------------------
  // Ordering matrix: row of the checked entry = older entries of the other kind whose
  // physical byte range overlaps (per pair of accessed pages: same page, offsets intersect).
  // ---------------------------------------------------------------------------------------
  logic [D-1:0] chk_row;

  // In-page byte range of page p of a span, and whether page p is accessed.
  function automatic logic [PAGE_OFS_W-1:0] pg_lo(logic [PAGE_OFS_W-1:0] s_lo, int unsigned p);
    return (p == 0) ? s_lo : '0;
  endfunction

  function automatic logic [PAGE_OFS_W-1:0] pg_hi(logic two, logic [PAGE_OFS_W-1:0] e_lo,
                                                  int unsigned p);
    return ((p == 0) && two) ? '1 : e_lo;
  endfunction

  function automatic logic pg_used(logic two, logic ok, int unsigned p);
    return ok && ((p == 0) || two);
  endfunction

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // struct views: only some fields are used here
    lsu_span_t sp_c;
    /* verilator lint_on UNUSEDSIGNAL */
    lsu_page_t pg_c[2];
    liq_idx_t pos_c;
    logic st_c;
    logic el_c;
    // The checked entry's fields through the one-hot select (a register of the front end), so
    // that no binary index drives the selection of every field.
    sp_c    = '0;
    pg_c[0] = '0;
    pg_c[1] = '0;
    st_c    = 1'b0;
    el_c    = 1'b0;
    for (int unsigned i = 0; i < D; i++) begin
      sp_c    = sp_c | ({$bits(lsu_span_t) {i_chk_sel[i]}} & span_r[i]);
      pg_c[0] = pg_c[0] | ({$bits(lsu_page_t) {i_chk_sel[i]}} & page_r[i][0]);
      pg_c[1] = pg_c[1] | ({$bits(lsu_page_t) {i_chk_sel[i]}} & page_r[i][1]);
      st_c    = st_c | (i_chk_sel[i] && snap_r[i].store);
      el_c    = el_c | (i_chk_sel[i] && snap_r[i].elem);
    end
    pos_c = i_chk_idx - head_idx;
    for (int unsigned j = 0; j < D; j++) begin
      logic older;
      logic ovl;
      older = valid_r[j] && (liq_idx_t'(liq_idx_t'(j) - head_idx) < pos_c) &&
          (snap_r[j].store != st_c);
      // An element access has no span: it overlaps everything.
      ovl = snap_r[j].elem || el_c;
      for (int unsigned a = 0; a < 2; a++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (pg_used(
                  sp_c.two_pages, pg_c[a].ok, a
              ) && pg_used(
                  span_r[j].two_pages, page_r[j][b].ok, b
              ) && (pg_c[a].ppn == page_r[j][b].ppn) && (pg_lo(
                  sp_c.s_lo, a
              ) <= pg_hi(
                  span_r[j].two_pages, span_r[j].e_rel[PAGE_OFS_W-1:0], b
              )) && (pg_lo(
                  span_r[j].s_lo, b
              ) <= pg_hi(
                  sp_c.two_pages, sp_c.e_rel[PAGE_OFS_W-1:0], a
              ))) begin
            ovl = 1'b1;
          end
        end
      end
      chk_row[j] = older && ovl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dep_r <= '0;
    end else begin
      for (int unsigned i = 0; i < D; i++) begin
        if (i_chk_valid && (i_chk_idx == liq_idx_t'(i))) dep_r[i] <= chk_row;
        else if (i_alloc_valid && (tail_idx == liq_idx_t'(i))) dep_r[i] <= '0;
        if (free_head) dep_r[i][head_idx] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_full)
  else $error("pip_lsu_liq: allocation while full");

  a_alloc_no_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_kill)
  else $error("pip_lsu_liq: allocation of a survivor while older entries are killed");

  a_iss_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_iss_fire |-> valid_r[o_iss_idx] && committed_eff[o_iss_idx] &&
                   (snap_r[o_iss_idx].tag == i_iss_tag))
  else $error("pip_lsu_liq: issued instruction does not match the LIQ entry at the pointer");

  a_iss_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) liq_dist(
      iss_r, head_r
  ) <= liq_dist(
      tail_r, head_r
  ))
  else $error("pip_lsu_liq: issue pointer outside the queue");

  a_kill_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill |-> liq_dist(
      o_new_tail, head_r
  ) >= liq_dist(
      iss_r, head_r
  ))
  else $error("pip_lsu_liq: kill of an issued entry");

  for (genvar i = 0; i < D; i++) begin : gen_a
    a_cnt_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[i] && (out_r[i] == '0)) |->
        !((i_dec_valid[0] && (i_dec_idx[0] == liq_idx_t'(i))) ||
          (i_dec_valid[1] && (i_dec_idx[1] == liq_idx_t'(i)))) ||
        (i_inc_valid[0] && (i_inc_idx[0] == liq_idx_t'(i))) ||
        (i_inc_valid[1] && (i_inc_idx[1] == liq_idx_t'(i))))
    else $error("pip_lsu_liq: outstanding-burst counter underflow");

    a_done_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_done_valid[0] && (i_done_idx[0] == liq_idx_t'(i))) ||
       (i_done_valid[1] && (i_done_idx[1] == liq_idx_t'(i)))) |-> valid_r[i] && committed_r[i])
    else $error("pip_lsu_liq: done event for an entry that is not committed");
  end

  // An entry outlives its instruction only once it is done, and it is done only once committed:
  // commit and kill, which match entries by tag, never touch it as uncommitted.
  a_done_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & done_r & ~committed_r) == '0)
  else $error("pip_lsu_liq: a done entry that is not committed");

  a_commit_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid |-> $onehot0(
      committed_eff & ~committed_r
  ))
  else $error("pip_lsu_liq: a commit matches more than one uncommitted entry");

  a_ord_end_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ord_end_r & valid_r & ~o_mem_done & ~done_r) == '0)
  else $error("pip_lsu_liq: ordering end of a load that is neither memory done nor done");

  a_chk_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk_valid |-> (i_chk_sel == (D'(1) << i_chk_idx)))
  else $error("pip_lsu_liq: one-hot select of the checked entry differs from its index");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc_valid, i_kill_valid, i_commit_valid, i_iss_fire}
  ))
  else $error("pip_lsu_liq: control input unknown");
`endif

endmodule
