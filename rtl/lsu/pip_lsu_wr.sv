// pip_lsu_wr: store bursts, AW/W/B channels, write table and store completion.
// Burst walk (issued stores in order, 4-entry queue): the beat span of the store's body is cut
//   at the span's last beat and at aligned 16-beat blocks (no burst crosses 4 KiB). A burst of
//   an ok page is loaded into the AW register when no older overlapping load is still
//   receiving data (i_dep_clear) and a write-table entry is free; a burst of a page that is not
//   accessed gets a skip descriptor. Every burst gets a descriptor for the W path (4 entries).
// AW: o_axi_aw* from the AW register, held until i_axi_awready. AWID = low bits of the
//   physical page number, so writes to the same 4 KiB page share an ID and keep their order.
// W: beats from the store aligner in descriptor order, after the burst's AW handshake, WLAST on
//   the burst's last beat; skip descriptors drop their beats. The last descriptor of a store
//   marks its walk done (LIQ).
// Element stores: instead of bursts, the element records of pip_lsu_ste (i_er_*, in element
//   order): an active element is one narrow write (AWLEN 0, AWSIZE = eew, AWID = low bits of its
//   physical page number) with a one-beat descriptor, a group or segment piece record one INCR
//   burst of blen + 1 full beats; an inactive record makes no transfer (an inactive last one,
//   pushed once the splitter's walk has ended, makes a descriptor without beats: walk done).
// B (o_axi_bready = 1): completes the oldest outstanding burst of that ID; SLVERR/DECERR raise a
//   bus-error event (first error of a store only). Completion: in store order, once the
//   oldest store's walk is done (last W beat sent; the LIQ tracks its write responses), a
//   completion request (o_cpl_*) goes to the top, which always grants it.
module pip_lsu_wr
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Issued stores
    input  logic                       i_push,
    input  liq_idx_t                   i_push_idx,
    /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
    input  pip_iss_t                   i_push_iss,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_full,
    // LIQ state and events
    input  lsu_snap_t                  i_snap       [LIQ_DEPTH],
    input  lsu_span_t                  i_span       [LIQ_DEPTH],
    input  lsu_page_t                  i_page       [LIQ_DEPTH][2],
    input  logic      [ LIQ_DEPTH-1:0] i_dep_clear,
    input  logic      [ LIQ_DEPTH-1:0] i_walk_done,
    output logic                       o_inc_valid,
    output liq_idx_t                   o_inc_idx,
    output logic                       o_dec_valid,
    output liq_idx_t                   o_dec_idx,
    output logic                       o_walk_valid,
    output liq_idx_t                   o_walk_idx,
    // Aligned W beats from the store data path
    input  logic                       i_w_valid,
    output logic                       o_w_pop,
    input  logic      [AXI_DATA_W-1:0] i_w_data,
    input  logic      [AXI_STRB_W-1:0] i_w_strb,
    // Element records of element stores
    input  logic                       i_er_valid,
    input  lsu_ewr_t                   i_er,
    output logic                       o_er_pop,
    // AXI4 write channels
    output logic                       o_axi_awvalid,
    input  logic                       i_axi_awready,
    output logic      [  AXI_ID_W-1:0] o_axi_awid,
    output logic      [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic      [           7:0] o_axi_awlen,
    output logic      [           2:0] o_axi_awsize,
    output logic      [           1:0] o_axi_awburst,
    output logic                       o_axi_awlock,
    output logic      [           3:0] o_axi_awcache,
    output logic      [           2:0] o_axi_awprot,
    output logic      [           3:0] o_axi_awqos,
    output logic                       o_axi_wvalid,
    input  logic                       i_axi_wready,
    output logic      [AXI_DATA_W-1:0] o_axi_wdata,
    output logic      [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                       o_axi_wlast,
    input  logic                       i_axi_bvalid,
    output logic                       o_axi_bready,
    input  logic      [  AXI_ID_W-1:0] i_axi_bid,
    input  logic      [           1:0] i_axi_bresp,
    // Store completion
    output logic                       o_cpl_valid,
    output pip_sbid_t                  o_cpl_sb,
    output liq_idx_t                   o_cpl_idx,
    input  logic                       i_cpl_take,
    // Bus-error event
    output logic                       o_err_valid,
    output lsu_berr_t                  o_err,
    // Status
    output logic                       o_busy
);

  localparam int unsigned QD = 4;
  // The completion queue holds every issued store until its completion (last W beat), a loop
  // of issue, data reads and W beats: an executing store holds a scoreboard entry, so SB_DEPTH
  // entries cover every store that can be issued and never limit the rate.
  localparam int unsigned CQD = SB_DEPTH;
  localparam int unsigned DD = 4;
  localparam int unsigned N = WR_BURSTS;

  if (N != (1 << WT_W)) begin : gen_wt_check
    $error("pip_lsu_wr: WR_BURSTS must be a power of two");
  end
  if (PPN_W < WT_W) begin : gen_id_check
    $error("pip_lsu_wr: page number narrower than the write ID");
  end

  typedef struct packed {
    liq_idx_t  idx;
    pip_sbid_t sb_id;
    pip_vl_t   vl;
    pip_vl_t   vstart;
  } bq_t;

  // ---------------------------------------------------------------------------------------
  // Store queues: burst walk and completion
  // ---------------------------------------------------------------------------------------
  bq_t q_in;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  bq_t bq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  bq_t cq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bq_valid;
  logic bq_pop;
  logic cq_valid;
  logic bq_full;
  logic cq_full;
  logic [$clog2(QD+1)-1:0] unused_bq_cnt;
  logic [$clog2(CQD+1)-1:0] unused_cq_cnt;
  logic unused_bq_empty;
  logic unused_cq_empty;
  logic unused_bq_ready;
  logic unused_cq_ready;

  always_comb begin
    q_in.idx    = i_push_idx;
    q_in.sb_id  = i_push_iss.sb_id;
    q_in.vl     = i_push_iss.vl;
    q_in.vstart = i_push_iss.vstart;
  end

  pip_fifo #(
      .DEPTH     (QD),
      .T         (bq_t),
      .CHECK_PUSH(1'b1)
  ) u_bq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push),
      .o_push_ready(unused_bq_ready),
      .i_push_data (q_in),
      .o_pop_valid (bq_valid),
      .i_pop_ready (bq_pop),
      .o_pop_data  (bq_head),
      .o_count     (unused_bq_cnt),
      .o_full      (bq_full),
      .o_empty     (unused_bq_empty)
  );

  pip_fifo #(
      .DEPTH     (CQD),
      .T         (bq_t),
      .CHECK_PUSH(1'b1)
  ) u_cq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push),
      .o_push_ready(unused_cq_ready),
      .i_push_data (q_in),
      .o_pop_valid (cq_valid),
      .i_pop_ready (i_cpl_take),
      .o_pop_data  (cq_head),
      .o_count     (unused_cq_cnt),
      .o_full      (cq_full),
      .o_empty     (unused_cq_empty)
  );

  assign o_full = bq_full || cq_full;

  assign o_cpl_valid = cq_valid && i_walk_done[cq_head.idx];
  assign o_cpl_sb    = cq_head.sb_id;
  assign o_cpl_idx   = cq_head.idx;

  // ---------------------------------------------------------------------------------------
  // Burst walk
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t                   sn;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_span_t                   sp;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_page_t                   pg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     IMG_W-1:0] vsb;
  logic       [     IMG_W-1:0] vlb;
  logic       [     WIN_W-1:0] s_end;
  logic                        body;
  logic                        fresh_r;
  logic       [    BEAT_W-1:0] cur_r;
  logic       [    BEAT_W-1:0] cur;
  logic       [    BEAT_W-1:0] last;
  logic       [    BEAT_W-1:0] blk_end;
  logic       [    BEAT_W-1:0] bend;
  logic       [           3:0] blen;
  logic                        psel;
  logic                        pok;
  logic                        dq_full;
  logic                        aw_valid_r;
  logic                        aw_fire;
  logic                        wt_free_any;
  logic       [      WT_W-1:0] wt_free_id;
  logic                        go_nobeat;
  logic                        go_skip;
  logic                        go_burst;
  logic                        go_eaw;  // element write
  logic                        go_edrop;  // inactive element: no transfer
  logic                        go_eend;  // inactive last element: descriptor without beats
  logic                        go_aw;
  logic                        e_here;
  logic                        dq_push;
  lsu_wdesc_t                  dq_in;
  logic       [AXI_ADDR_W-1:0] aw_addr_nxt;

  assign sn = i_snap[bq_head.idx];
  assign sp = i_span[bq_head.idx];
  // Image bytes of the body: a segment store moves NF fields per element.
  assign vsb = nf_mul(IMG_W'(bq_head.vstart), sn.nf) << sn.eew;
  assign vlb = nf_mul(IMG_W'(bq_head.vl), sn.nf) << sn.eew;
  assign body = bq_head.vstart < bq_head.vl;
  assign s_end = WIN_W'(sp.s_lo) + WIN_W'(vlb - vsb) - 1'b1;
  assign cur = fresh_r ? BEAT_W'(sp.s_lo >> LG_DB) : cur_r;
  assign last = BEAT_W'(s_end >> LG_DB);
  assign psel = cur[BEAT_W-1];
  assign pg = i_page[bq_head.idx][psel];
  assign pok = !sn.empty && !sp.misal && pg.ok && (!psel || sp.two_pages);

  assign blk_end = cur | BEAT_W'(BLK_BEATS - 1);
  assign bend = (blk_end < last) ? blk_end : last;
  assign blen = 4'(bend - cur);
  assign aw_fire = aw_valid_r && i_axi_awready;

  assign go_nobeat = bq_valid && !body && !dq_full;
  assign go_skip = bq_valid && body && !sn.elem && !pok && !dq_full;
  assign go_burst  = bq_valid && body && !sn.elem && pok && !dq_full && i_dep_clear[bq_head.idx] &&
                     wt_free_any && (!aw_valid_r || aw_fire);
  assign e_here = bq_valid && body && sn.elem && i_er_valid;
  assign go_eaw = e_here && i_er.active && !dq_full && i_dep_clear[bq_head.idx] &&
                  wt_free_any && (!aw_valid_r || aw_fire);
  assign go_edrop = e_here && !i_er.active && !i_er.last;
  assign go_eend = e_here && !i_er.active && i_er.last && !dq_full;
  assign go_aw = go_burst || go_eaw;
  assign o_er_pop = go_eaw || go_edrop || go_eend;
  assign dq_push = go_nobeat || go_skip || go_burst || go_eaw || go_eend;
  assign bq_pop = go_nobeat || ((go_skip || go_burst) && (bend == last)) ||
                  ((go_eaw || go_eend) && i_er.last);

  always_comb begin
    dq_in.idx      = bq_head.idx;
    dq_in.wt       = wt_free_id;
    dq_in.beat0    = aw_addr_nxt[PAGE_OFS_W-1:LG_DB];
    dq_in.len      = sn.elem ? (i_er.grp ? i_er.blen : '0) : blen;
    dq_in.skip     = go_skip;
    dq_in.nobeat   = go_nobeat || go_eend;
    dq_in.last_ins = sn.elem ? (go_nobeat || i_er.last) : (go_nobeat || (bend == last));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b1;
    end else if (bq_pop) begin
      fresh_r <= 1'b1;
    end else if (go_skip || go_burst || o_er_pop) begin
      fresh_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_skip || go_burst) cur_r <= bend + 1'b1;
  end

  assign o_inc_valid = go_aw;
  assign o_inc_idx   = bq_head.idx;

  // AW register
  logic [      WT_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [           3:0] aw_len_r;
  logic [           2:0] aw_size_r;
  logic [      WT_W-1:0] aw_id_nxt;
  logic [           3:0] aw_cache_r;
  logic                  aw_priv_r;
  logic [AXI_ADDR_W-1:0] b_addr;

  assign b_addr = {pg.ppn, cur[BEAT_W-2:0], LG_DB'(0)};
  assign aw_id_nxt = go_eaw ? i_er.pa[PAGE_OFS_W+:WT_W] : pg.ppn[WT_W-1:0];
  assign aw_addr_nxt = go_eaw ? i_er.pa : b_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (go_aw) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_aw) begin
      aw_id_r    <= aw_id_nxt;
      aw_addr_r  <= aw_addr_nxt;
      aw_len_r   <= go_eaw ? (i_er.grp ? i_er.blen : '0) : blen;
      aw_size_r  <= (go_eaw && !i_er.grp) ? 3'(i_er.eew) : 3'(LG_DB);
      aw_cache_r <= go_eaw ? axcache(i_er.idem, i_er.cache) : axcache(pg.idem, pg.cache);
      aw_priv_r  <= sn.priv != 2'd0;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = AXI_ID_W'(aw_id_r);
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awlen   = 8'(aw_len_r);
  assign o_axi_awsize  = aw_size_r;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = aw_cache_r;
  assign o_axi_awprot  = {1'b0, 1'b1, aw_priv_r};
  assign o_axi_awqos   = 4'b0000;

  // ---------------------------------------------------------------------------------------
  // W path
  // ---------------------------------------------------------------------------------------
  lsu_wdesc_t                    dq_head;
  logic                          dq_valid;
  logic                          dq_pop;
  logic       [             3:0] wcnt_r;
  logic                          w_beat;
  logic                          w_end;
  logic       [$clog2(DD+1)-1:0] unused_dq_cnt;
  logic                          unused_dq_empty;
  logic                          unused_dq_ready;

  pip_fifo #(
      .DEPTH     (DD),
      .T         (lsu_wdesc_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_dq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(dq_push),
      .o_push_ready(unused_dq_ready),
      .i_push_data (dq_in),
      .o_pop_valid (dq_valid),
      .i_pop_ready (dq_pop),
      .o_pop_data  (dq_head),
      .o_count     (unused_dq_cnt),
      .o_full      (dq_full),
      .o_empty     (unused_dq_empty)
  );

  // W beats of a burst follow its AW handshake: aw_open counts accepted AWs whose W beats are
  // not all sent (the descriptors of real bursts are in AW order).
  logic [WT_W:0] aw_open_r;
  logic          w_open;

  assign w_open = aw_open_r != '0;
  assign o_axi_wvalid = dq_valid && !dq_head.nobeat && !dq_head.skip && i_w_valid && w_open;
  assign o_axi_wdata = i_w_data;
  assign o_axi_wstrb = i_w_strb;
  assign o_axi_wlast = wcnt_r == dq_head.len;

  // A beat leaves the W queue when sent, or dropped for a skip descriptor.
  assign w_beat  = dq_valid && !dq_head.nobeat && i_w_valid &&
                   (dq_head.skip || (i_axi_wready && w_open));
  assign o_w_pop = w_beat;
  assign w_end = w_beat && (wcnt_r == dq_head.len);
  assign dq_pop = (dq_valid && dq_head.nobeat) || w_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wcnt_r <= '0;
    end else if (w_end) begin
      wcnt_r <= '0;
    end else if (w_beat) begin
      wcnt_r <= wcnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + (WT_W + 1)'(aw_fire) - (WT_W + 1)'(w_end && !dq_head.skip);
    end
  end

  // First active byte of each burst or element write (its first active element, for the
  // bus-error address): the lowest strobed byte of its first beat with a strobe. Beats of a burst
  // are sent after its AW, so the entry's record is complete before its B response.
  logic [LG_DB-1:0] w_tz;
  logic             w_strb_none;
  logic             w_sent;

  pip_lzc #(
      .WIDTH   (AXI_STRB_W),
      .TRAILING(1'b1)
  ) u_w_tz (
      .i_data (i_w_strb),
      .o_count(w_tz),
      .o_zero (w_strb_none)
  );

  assign w_sent = w_beat && !dq_head.skip;

  assign o_walk_valid = dq_pop && dq_head.last_ins;
  assign o_walk_idx = dq_head.idx;

  // ---------------------------------------------------------------------------------------
  // Write table and B channel
  // ---------------------------------------------------------------------------------------
  logic [N-1:0] wt_valid_r;
  logic [WT_W-1:0] wt_id_r[N];
  liq_idx_t wt_idx_r[N];
  logic [AXI_ADDR_W-1:0] wt_addr_r[N];
  logic [N-1:0] wt_act_r;  // the write carried an active byte
  logic [PAGE_OFS_W-1:0] wt_fofs_r[N];  // page offset of its first active byte
  logic [N-1:0] wt_older_r[N];
  logic [N-1:0] b_match;
  logic [N-1:0] b_free;
  logic [WT_W-1:0] b_sel;
  logic b_none;
  logic unused_free_none;

  assign o_axi_bready = 1'b1;

  pip_lzc #(
      .WIDTH   (N),
      .TRAILING(1'b1)
  ) u_wt_free (
      .i_data (~wt_valid_r),
      .o_count(wt_free_id),
      .o_zero (unused_free_none)
  );
  assign wt_free_any = !unused_free_none;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      b_match[i] = i_axi_bvalid && wt_valid_r[i] && (AXI_ID_W'(wt_id_r[i]) == i_axi_bid) &&
                   !(|(wt_older_r[i] & wt_valid_r));
    end
  end

  pip_lzc #(
      .WIDTH   (N),
      .TRAILING(1'b1)
  ) u_b_sel (
      .i_data (b_match),
      .o_count(b_sel),
      .o_zero (b_none)
  );

  assign b_free = b_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_valid_r <= '0;
      wt_act_r   <= '0;
      for (int unsigned i = 0; i < N; i++) wt_older_r[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        wt_older_r[i] <= wt_older_r[i] & ~b_free;
      end
      wt_valid_r <= wt_valid_r & ~b_free;
      if (w_sent && !w_strb_none) wt_act_r[dq_head.wt] <= 1'b1;
      if (go_aw) begin
        wt_act_r[wt_free_id]   <= 1'b0;
        wt_valid_r[wt_free_id] <= 1'b1;
        for (int unsigned j = 0; j < N; j++) begin
          wt_older_r[wt_free_id][j] <= wt_valid_r[j] && !b_free[j] && (wt_id_r[j] == aw_id_nxt);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_aw) begin
      wt_id_r[wt_free_id]   <= aw_id_nxt;
      wt_idx_r[wt_free_id]  <= bq_head.idx;
      wt_addr_r[wt_free_id] <= aw_addr_nxt;
    end
    if (w_sent && !w_strb_none && !wt_act_r[dq_head.wt]) begin
      wt_fofs_r[dq_head.wt] <= {dq_head.beat0 + (PAGE_OFS_W - LG_DB)'(wcnt_r), w_tz};
    end
  end

  assign o_dec_valid = !b_none;
  assign o_dec_idx   = wt_idx_r[b_sel];

  // Only the first errored response of a store is reported (rep_r per LIQ entry, cleared when
  // the store's burst walk starts).
  logic [LIQ_DEPTH-1:0] rep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_r <= '0;
    end else begin
      if (bq_valid && fresh_r && (dq_push || o_er_pop)) rep_r[bq_head.idx] <= 1'b0;
      if (o_err_valid) rep_r[wt_idx_r[b_sel]] <= 1'b1;
    end
  end

  // An errored write without an active byte has no errored element: not reported.
  assign o_err_valid = !b_none && i_axi_bresp[1] && wt_act_r[b_sel] && !rep_r[wt_idx_r[b_sel]];
  always_comb begin
    o_err.valid = o_err_valid;
    o_err.addr  = {wt_addr_r[b_sel][AXI_ADDR_W-1:PAGE_OFS_W], wt_fofs_r[b_sel]};
    o_err.resp  = i_axi_bresp;
    o_err.write = 1'b1;
    o_err.idx   = wt_idx_r[b_sel];
  end

  assign o_busy = (|wt_valid_r) || aw_valid_r || dq_valid;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_awvalid && !i_axi_awready) |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awcache}
  ))
  else $error("pip_lsu_wr: AW payload changed while not accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_wvalid && !i_axi_wready) |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else $error("pip_lsu_wr: W payload changed while not accepted");

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> ((13)'(o_axi_awaddr[PAGE_OFS_W-1:0]) +
                       (13'({5'd0, o_axi_awlen} + 13'd1) << o_axi_awsize)) <=
                      13'(1 << PAGE_OFS_W))
  else $error("pip_lsu_wr: write burst crosses a 4 KiB boundary");

  a_aw_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_awvalid && (o_axi_awsize != 3'(LG_DB))) |->
      (o_axi_awlen == '0) && ((o_axi_awaddr & AXI_ADDR_W'((1 << o_axi_awsize) - 1)) == '0))
  else $error("pip_lsu_wr: narrow write of more than one beat or not aligned to its size");

  a_w_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_axi_wvalid && dq_valid && (dq_head.len == '0)) |-> o_axi_wlast)
  else $error("pip_lsu_wr: WLAST missing on a single-beat write");

  a_er_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_er_pop |-> bq_valid && sn.elem)
  else $error("pip_lsu_wr: element record taken for a store that is not an element store");

  a_b_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> $onehot(b_match))
  else $error("pip_lsu_wr: B response with an ID that has no outstanding burst");

  a_wt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_aw |-> !wt_valid_r[wt_free_id])
  else $error("pip_lsu_wr: more than WR_BURSTS writes outstanding");

  a_cpl_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_take |-> o_cpl_valid)
  else $error("pip_lsu_wr: completion taken without a request");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_axi_bvalid, i_axi_awready, i_axi_wready, dq_valid, bq_valid}
  ))
  else $error("pip_lsu_wr: control state unknown");
`endif

endmodule
