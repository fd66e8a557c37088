// pip_lsu_ar: run-ahead read generator. Walks the LIQ in program order and, for each span
// load, the beats of its fetched span in bursts that end at the span's last beat or at the end
// of the aligned 16-beat block (no burst crosses 4 KiB); beats of pages that are not ok are
// skipped. A burst is loaded into the AR register when the load is ordered and no older
// overlapping store is outstanding, its page is idempotent or the load is committed, a
// read-table entry is free and the read data buffer has a slot for every beat.
// Element loads (load access walk, pip_lsu_eag, requester XW_LD): the elements of
// [vstart, evl), one per cycle, one buffer slot each: a narrow single-beat read (idempotent
// page; device page once committed, below the resolved vl and active, v0 being final once the
// load is the oldest executing instruction), or a zero slot without a read (misaligned, not ok,
// or not to be read). A group of a dense walk is one INCR burst of the beats it occupies, one
// group slot per beat; a piece of a strided or indexed segment one INCR burst of its full beats
// (or as many zero slots), each slot recording the piece's beat offset. An indexed load starts
// its walk once resolved and the index reader is idle, and takes its indices from the reader.
// Loading reserves the read-table entry and the slots (the buffer tail is owned here) and
// counts the read in the LIQ. o_axi_ar* come from the AR register, held until i_axi_arready;
// one read per cycle. On a kill that reaches the walk, the buffer tail returns to the tail
// recorded when the walk reached the oldest killed entry, which frees every slot of killed
// loads at once.
module pip_lsu_ar
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // AXI4 read address channel
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    output logic       [  AXI_ID_W-1:0] o_axi_arid,
    output logic       [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic       [           7:0] o_axi_arlen,
    output logic       [           2:0] o_axi_arsize,
    output logic       [           1:0] o_axi_arburst,
    output logic                        o_axi_arlock,
    output logic       [           3:0] o_axi_arcache,
    output logic       [           2:0] o_axi_arprot,
    output logic       [           3:0] o_axi_arqos,
    // Read table allocation
    input  logic                        i_rt_free_any,
    input  logic       [      RT_W-1:0] i_rt_free_id,
    output logic                        o_rt_alloc,
    output logic       [      RT_W-1:0] o_rt_alloc_id,
    output liq_idx_t                    o_rt_alloc_idx,
    output rdb_ptr_t                    o_rt_alloc_first,
    output logic       [           3:0] o_rt_alloc_len,
    output logic                        o_rt_alloc_narrow,
    output logic                        o_rt_alloc_grp,
    output logic       [AXI_ADDR_W-1:0] o_rt_alloc_pa,
    // Read data buffer
    input  rdb_ptr_t                    i_rdb_head,
    output rdb_ptr_t                    o_rdb_tail,
    output logic                        o_rsv_valid,
    output logic       [           3:0] o_rsv_len,
    output logic                        o_rsv_zero,
    output logic       [     LG_DB-1:0] o_rsv_ofs,
    output logic                        o_rsv_grp,
    // LIQ events
    output logic                        o_inc_valid,
    output liq_idx_t                    o_inc_idx,
    output logic                        o_walk_valid,
    output liq_idx_t                    o_walk_idx,
    // LIQ state
    input  lsu_snap_t                   i_snap           [LIQ_DEPTH],
    input  lsu_span_t                   i_span           [LIQ_DEPTH],
    input  lsu_page_t                   i_page           [LIQ_DEPTH][2],
    input  logic       [ LIQ_DEPTH-1:0] i_valid,
    input  logic       [ LIQ_DEPTH-1:0] i_ordered,
    input  logic       [ LIQ_DEPTH-1:0] i_resolved,
    input  logic       [ LIQ_DEPTH-1:0] i_committed,
    input  logic       [ LIQ_DEPTH-1:0] i_dep_clear,
    input  pip_vl_t                     i_res_vl         [LIQ_DEPTH],
    input  pip_sbid_t                   i_sb             [LIQ_DEPTH],
    input  logic       [ LIQ_DEPTH-1:0] i_issued,
    input  pip_sbid_t                   i_sb_head,
    input  logic       [      VLEN-1:0] i_v0,
    input  liq_ptr_t                    i_head,
    input  liq_ptr_t                    i_tail,
    input  logic                        i_kill,
    input  logic       [ LIQ_DEPTH-1:0] i_kill_vec,
    input  liq_ptr_t                    i_new_tail,
    // Index reader (owner XW_LD)
    output lsu_ixreq_t                  o_ix,
    input  lsu_ixrsp_t                  i_ix,
    // Translation requests of the load access walk
    output logic                        o_xreq_valid,
    output logic       [     VPN_W-1:0] o_xreq_vpn,
    output logic                        o_xreq_store,
    output logic       [           1:0] o_xreq_priv,
    output liq_idx_t                    o_xreq_idx,
    input  logic                        i_xreq_take,
    input  logic                        i_xrsp_valid,
    input  lsu_page_t                   i_xrsp,
    // Status
    output logic                        o_busy
);

  if (RDB_BEATS != (1 << RDB_W)) begin : gen_rdb_check
    $error("pip_lsu_ar: RDB_BEATS must be a power of two");
  end
  if (RDB_BEATS < BLK_BEATS) begin : gen_rdb_size_check
    $error("pip_lsu_ar: RDB_BEATS must hold one 16-beat burst");
  end

  localparam logic [BEAT_W-1:0] PAGE1_BEAT = BEAT_W'(1) << (BEAT_W - 1);

  // ---------------------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------------------
  liq_ptr_t               ar_ptr_r;
  logic                   fresh_r;
  logic      [BEAT_W-1:0] cur_r;
  rdb_ptr_t               tail_r;
  rdb_ptr_t               start_r    [LIQ_DEPTH];
  // The buffer tail when the walk reached an entry, recorded in the first cycle in which the
  // entry is there: while the LIQ is full the walk pointer can sit at the tail, whose index is
  // that of the head entry, and must not overwrite the head entry's start.
  logic                   rec_pend_r;
  logic                   rec_now;

  liq_idx_t               idx;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t              sn;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_span_t              sp;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_page_t              pg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   here;
  logic      [BEAT_W-1:0] cur;
  logic      [BEAT_W-1:0] last;
  logic      [BEAT_W-1:0] blk_end;
  logic      [BEAT_W-1:0] bend;
  logic      [       3:0] blen;
  logic                   psel;
  logic                   pok;
  logic      [   RDB_W:0] rdb_used;
  logic      [   RDB_W:0] rdb_free;
  logic                   ar_valid_r;
  logic                   ar_fire;
  logic                   go_burst;
  logic                   skip_page;
  logic                   advance;
  logic                   rewind;
  liq_ptr_t               ptr_nxt;
  rdb_ptr_t               tail_nxt;

  assign idx = ar_ptr_r[LIQ_W-1:0];
  assign sn = i_snap[idx];
  assign sp = i_span[idx];
  assign here = (ar_ptr_r != i_tail) && i_valid[idx] && i_ordered[idx] && !i_kill_vec[idx];
  assign cur = fresh_r ? BEAT_W'(sp.s_lo >> LG_DB) : cur_r;
  assign last = BEAT_W'(sp.e_rel >> LG_DB);
  assign psel = cur[BEAT_W-1];
  assign pg = i_page[idx][psel];
  assign pok = !sn.empty && !sp.misal && pg.ok && (!psel || sp.two_pages);

  assign blk_end = cur | BEAT_W'(BLK_BEATS - 1);
  assign bend = (blk_end < last) ? blk_end : last;
  assign blen = 4'(bend - cur);

  assign rdb_used = tail_r - i_rdb_head;
  assign rdb_free = (RDB_W + 1)'(RDB_BEATS) - rdb_used;
  assign ar_fire = ar_valid_r && i_axi_arready;

  assign go_burst  = here && !sn.store && !sn.elem && pok && i_dep_clear[idx] &&
                     (pg.idem || i_committed[idx]) && i_rt_free_any &&
                     (rdb_free >= (RDB_W + 1)'(blen) + 1'b1) && (!ar_valid_r || ar_fire);
  assign skip_page = here && !sn.store && !sn.elem && !pok;

  // ---------------------------------------------------------------------------------------
  // Element loads: load access walk
  // ---------------------------------------------------------------------------------------
  logic            e_mode;
  logic            e_run_r;
  logic            e_start;
  logic            ix_take;
  logic            eag_busy;
  logic            ev;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: the virtual address is not used here
  lsu_elem_t       el;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            v0_final;
  logic            e_read;
  logic            e_wait;
  logic            e_read_go;
  logic            e_zero_go;
  logic            e_take;
  logic            e_room;
  logic            z_last;
  logic      [3:0] z_cnt_r;  // zero slots reserved for the piece shown by the generator

  assign e_mode = here && !sn.store && sn.elem && !sn.empty;
  assign e_start = e_mode && !e_run_r && !eag_busy && (!sn.ix || (i_resolved[idx] && i_ix.ready));

  assign o_ix.start = e_start && sn.ix;
  assign o_ix.stop = 1'b0;
  assign o_ix.take = ix_take;
  assign o_ix.walk.idx = idx;
  assign o_ix.walk.ix_reg = sn.ix_reg;
  assign o_ix.walk.ix_eew = sn.ix_eew;
  assign o_ix.walk.first = sn.vstart;
  assign o_ix.walk.fin = sn.evl;

  pip_lsu_eag u_eag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (e_start),
      .i_ix        (sn.ix),
      .i_base      (sn.base),
      .i_stride    (sn.stride),
      .i_first     (sn.vstart),
      .i_end       (sn.evl),
      .i_eew       (sn.eew),
      .i_nf        (sn.nf),
      .i_store     (1'b0),
      .i_priv      (sn.priv),
      .i_idx       (idx),
      .i_stop      (1'b0),
      .i_kill_vec  (i_kill_vec),
      .o_busy      (eag_busy),
      .i_ix_valid  (i_ix.valid),
      .i_ix_index  (i_ix.index),
      .o_ix_take   (ix_take),
      .o_valid     (ev),
      .o_elem      (el),
      .i_take      (e_take),
      .o_xreq_valid(o_xreq_valid),
      .o_xreq_vpn  (o_xreq_vpn),
      .o_xreq_store(o_xreq_store),
      .o_xreq_priv (o_xreq_priv),
      .o_xreq_idx  (o_xreq_idx),
      .i_xreq_take (i_xreq_take),
      .i_xrsp_valid(i_xrsp_valid),
      .i_xrsp      (i_xrsp)
  );

  // v0 is final for a masked load once it is issued and the oldest executing instruction.
  assign v0_final = i_issued[idx] && (i_sb_head == i_sb[idx]);

  // Idempotent pages are read at once; a device element waits for commit, then for the final
  // v0 of a masked load, and is read only below the resolved vl and when active.
  always_comb begin
    e_read = 1'b0;
    e_wait = 1'b0;
    if (el.misal || !el.pg.ok) begin
      e_read = 1'b0;
    end else if (el.pg.idem) begin
      e_read = 1'b1;
    end else if (!i_committed[idx]) begin
      e_wait = 1'b1;
    end else if (el.i >= i_res_vl[idx]) begin
      e_read = 1'b0;
    end else if (sn.vm) begin
      e_read = 1'b1;
    end else if (!v0_final) begin
      e_wait = 1'b1;
    end else begin
      e_read = i_v0[ELEM_W'(el.i)];
    end
  end

  // A group or a segment piece needs a slot for each of its beats (el.blen is 0 for a single
  // element); a piece that is not read takes as many zero slots.
  assign e_room = rdb_free > (RDB_W + 1)'(el.blen);
  assign e_read_go = e_mode && e_run_r && ev && e_read && i_dep_clear[idx] && i_rt_free_any &&
                     e_room && (!ar_valid_r || ar_fire);
  // A piece that is not read gets its blen + 1 zero slots one per cycle (a zero slot is
  // reserved alone); the piece is taken with its last one.
  assign e_zero_go = e_mode && e_run_r && ev && !e_read && !e_wait && (rdb_free != '0);
  assign z_last = z_cnt_r == el.blen;
  assign e_take = e_read_go || (e_zero_go && z_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_run_r <= 1'b0;
    end else if (rewind || advance) begin
      e_run_r <= 1'b0;
    end else if (e_start) begin
      e_run_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_cnt_r <= '0;
    end else if (rewind || e_take || e_start) begin
      z_cnt_r <= '0;
    end else if (e_zero_go) begin
      z_cnt_r <= z_cnt_r + 1'b1;
    end
  end

  // The walk of an entry ends with its last burst, or when the remaining span is not accessed.
  always_comb begin
    advance = 1'b0;
    if (here && (sn.store || sn.empty)) begin
      advance = 1'b1;
    end else if (go_burst && (bend == last)) begin
      advance = 1'b1;
    end else if (skip_page && !(!psel && sp.two_pages)) begin
      advance = 1'b1;
    end else if (e_take && el.last) begin
      advance = 1'b1;
    end
  end

  assign o_walk_valid = here && !sn.store && advance;
  assign o_walk_idx   = idx;
  assign o_inc_valid  = go_burst || e_read_go;
  assign o_inc_idx    = idx;
  assign rec_now = rec_pend_r && (ar_ptr_r != i_tail) && i_valid[idx];

  // The walk is at or past the oldest killed entry. Killed entries are a suffix of the LIQ and
  // the walk lies in [head, tail], so that is: the walk's entry is killed, or the walk is at
  // the tail; the kill vector gives it without the survivor count behind i_new_tail.
  assign rewind  = i_kill && ((ar_ptr_r == i_tail) || i_kill_vec[idx]);
  assign ptr_nxt = rewind ? i_new_tail : (advance ? ar_ptr_r + 1'b1 : ar_ptr_r);

  always_comb begin
    if (rewind)
      tail_nxt = rec_pend_r && (i_new_tail == ar_ptr_r) ? tail_r : start_r[i_new_tail[LIQ_W-1:0]];
    else if (go_burst) tail_nxt = tail_r + rdb_ptr_t'(blen) + 1'b1;
    else if (e_read_go) tail_nxt = tail_r + rdb_ptr_t'(el.blen) + 1'b1;
    else if (e_zero_go) tail_nxt = tail_r + 1'b1;
    else tail_nxt = tail_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ptr_r <= '0;
      fresh_r <= 1'b1;
      tail_r <= '0;
      rec_pend_r <= 1'b1;
      for (int unsigned i = 0; i < LIQ_DEPTH; i++) start_r[i] <= '0;
    end else begin
      ar_ptr_r <= ptr_nxt;
      tail_r   <= tail_nxt;
      if (rec_now) start_r[idx] <= tail_r;
      if (ptr_nxt != ar_ptr_r) rec_pend_r <= 1'b1;
      else if (rec_now) rec_pend_r <= 1'b0;
      if (rewind || advance) begin
        fresh_r <= 1'b1;
      end else if (go_burst) begin
        fresh_r <= 1'b0;
      end else if (skip_page) begin
        fresh_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_burst) cur_r <= bend + 1'b1;
    else if (skip_page) cur_r <= PAGE1_BEAT;
  end

  assign o_rdb_tail = tail_r;

  // ---------------------------------------------------------------------------------------
  // Read table allocation and AR register
  // ---------------------------------------------------------------------------------------
  assign o_rt_alloc = go_burst || e_read_go;
  assign o_rt_alloc_id = i_rt_free_id;
  assign o_rt_alloc_idx = idx;
  assign o_rt_alloc_first = tail_r;
  assign o_rt_alloc_len = go_burst ? blen : el.blen;
  // A segment piece is a burst of full beats, recorded like a group burst (an errored beat
  // carries its beat address).
  assign o_rt_alloc_narrow = e_read_go && !el.grp && !el.seg;
  assign o_rt_alloc_grp = e_read_go && (el.grp || el.seg);
  assign o_rt_alloc_pa = el.pa;
  assign o_rsv_valid = go_burst || e_read_go || e_zero_go;
  assign o_rsv_len = go_burst ? blen : (e_read_go ? el.blen : '0);
  assign o_rsv_zero = e_zero_go;
  // Every slot of a segment piece records the piece's beat offset (the load aligner uses it
  // at the first slot of each segment), whether the piece is read or not.
  assign o_rsv_ofs = ((e_read_go && !el.grp) || (e_zero_go && el.seg)) ? el.pa[LG_DB-1:0] : '0;
  assign o_rsv_grp = e_read_go && el.grp;

  logic [      RT_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [           3:0] ar_len_r;
  logic [           2:0] ar_size_r;
  logic [           3:0] ar_cache_r;
  logic                  ar_priv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (go_burst || e_read_go) begin
      ar_valid_r <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_burst) begin
      ar_id_r    <= i_rt_free_id;
      ar_addr_r  <= {pg.ppn, cur[BEAT_W-2:0], LG_DB'(0)};
      ar_len_r   <= blen;
      ar_size_r  <= 3'(LG_DB);
      ar_cache_r <= axcache(pg.idem, pg.cache);
      ar_priv_r  <= sn.priv != 2'd0;
    end else if (e_read_go) begin
      ar_id_r    <= i_rt_free_id;
      ar_addr_r  <= (el.grp || el.seg) ? {el.pa[AXI_ADDR_W-1:LG_DB], LG_DB'(0)} : el.pa;
      ar_len_r   <= el.blen;
      ar_size_r  <= (el.grp || el.seg) ? 3'(LG_DB) : 3'(sn.eew);
      ar_cache_r <= axcache(el.pg.idem, el.pg.cache);
      ar_priv_r  <= sn.priv != 2'd0;
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid    = AXI_ID_W'(ar_id_r);
  assign o_axi_araddr  = ar_addr_r;
  assign o_axi_arlen   = 8'(ar_len_r);
  assign o_axi_arsize  = ar_size_r;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = ar_cache_r;
  assign o_axi_arprot  = {1'b0, 1'b1, ar_priv_r};
  assign o_axi_arqos   = 4'b0000;
  assign o_busy        = ar_valid_r || eag_busy;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rewind_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind == (i_kill && (liq_dist(
      ar_ptr_r, i_head
  ) >= liq_dist(
      i_new_tail, i_head
  ))))
  else $error("pip_lsu_ar: kill rewind differs from the walk position against the new tail");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_arvalid && !i_axi_arready) |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arcache, o_axi_arprot}
  ))
  else $error("pip_lsu_ar: AR payload changed while not accepted");

  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> ((13)'(o_axi_araddr[PAGE_OFS_W-1:0]) +
                       (13'({5'd0, o_axi_arlen} + 13'd1) << o_axi_arsize)) <=
                      13'(1 << PAGE_OFS_W))
  else $error("pip_lsu_ar: read burst crosses a 4 KiB boundary");

  a_ar_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_arvalid && (o_axi_arsize != 3'(LG_DB))) |->
      (o_axi_arlen == '0) && ((o_axi_araddr & AXI_ADDR_W'((1 << o_axi_arsize) - 1)) == '0))
  else $error("pip_lsu_ar: narrow read of more than one beat or not aligned to its size");

  a_elem_of_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e_mode && e_run_r && ev) |-> (el.i >= sn.vstart) && (el.i < sn.evl))
  else $error("pip_lsu_ar: element outside [vstart, evl) of the walked load");

  a_grp_idem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e_mode && e_run_r && ev && el.grp) |-> el.pg.ok && el.pg.idem && !el.misal && e_read)
  else $error("pip_lsu_ar: group of a dense load on a page that is not ok and idempotent");

  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_arlen < 8'(BLK_BEATS))
  else $error("pip_lsu_ar: read burst longer than 16 beats");

  a_rdb_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rdb_used <= (RDB_W + 1)'(RDB_BEATS))
  else $error("pip_lsu_ar: read data buffer over-reserved");

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) liq_dist(
      ar_ptr_r, i_head
  ) <= liq_dist(
      i_tail, i_head
  ))
  else $error("pip_lsu_ar: walk pointer outside the LIQ");

  a_burst_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_burst |-> (cur <= last))
  else $error("pip_lsu_ar: burst beyond the span");
`endif

endmodule
