// pip_lsu_lda: load beat stream and load aligner. Takes issued loads in order (i_push, a
// 4-entry queue) and walks the beats of each load's fetched span, one per cycle: a beat of an
// ok page releases the read-data-buffer head (waiting until it is written), a beat of a page
// that is not ok, or the trailing beat a misaligned span may need, is a zero beat. In the next
// cycle the aligner forms EGs: with o = base mod DB, EG j is bytes [o, DB) of one beat followed
// by bytes [0, o) of the next; with o = 0 each beat is one EG. Errored beats are zero; each
// errored beat, group slot or element read in the body is offered to the bus-error check
// (pip_lsu_lerr) in its aligner cycle, which precedes the push of the load's last EG (the
// stream waits while a check runs; o_hold_* name the checked load, whose last op waits in
// pip_lsu_ld until the check is over). Aligned EGs enter a 4-entry queue, then the segment
// deinterleaver (pip_lsu_sdi, o_eg_*); a beat is released only when the queue has room.
// An element load releases one slot per element of [vstart, evl) (zero slots included); the
// aligner rotates the element's bytes from its beat offset to its EG offset, merges them into
// the EG being assembled and pushes the EG with its last element. A group slot (dense load,
// i_head_grp) carries the elements of its beat: rotated, compacted (byte (m << eew) + b from
// (m << ls) + b), rotated to their EG offset; bytes past the EG's end start the next EG. A
// slot of a strided or indexed segment load carries the fields of its segment in the beat
// from the piece's offset (known with the data), placed at their segment-image offset; the
// aligner finds the load's last slot, so the stream waits one cycle after such a load.
// One beat, group slot or element per cycle.
module pip_lsu_lda
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Issued loads
    input  logic                       i_push,
    input  liq_idx_t                   i_push_idx,
    input  pip_vl_t                    i_push_vl,
    output logic                       o_full,
    // LIQ state
    input  lsu_snap_t                  i_snap      [LIQ_DEPTH],
    input  lsu_span_t                  i_span      [LIQ_DEPTH],
    input  lsu_page_t                  i_page      [LIQ_DEPTH][2],
    // Read data buffer
    input  logic                       i_head_valid,
    input  logic                       i_head_grp,
    output logic                       o_pop,
    input  logic      [AXI_DATA_W-1:0] i_rdata,
    input  logic      [           1:0] i_rresp,
    input  logic                       i_rzero,
    input  logic      [     LG_DB-1:0] i_rofs,
    // Aligned EGs
    output logic                       o_eg_valid,
    input  logic                       i_eg_pop,
    output pip_eg_t                    o_eg_data,
    // Bus-error check: scoreboard entries, scoreboard head and mask (pip_lsu_lerr); a check
    // of the load of LIQ entry o_hold_idx is in progress
    input  pip_sbid_t                  i_sb        [LIQ_DEPTH],
    input  pip_sbid_t                  i_sb_head,
    input  logic      [      VLEN-1:0] i_v0,
    output logic                       o_hold_valid,
    output liq_idx_t                   o_hold_idx,
    // Bus-error event
    output logic                       o_err_valid,
    output lsu_berr_t                  o_err
);

  localparam int unsigned QD = 4;
  localparam int unsigned AFD = 4;
  localparam int unsigned AF_CNT_W = $clog2(AFD + 1);
  localparam int unsigned QC_W = $clog2(QD + 1);
  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned NK_W = (VL_W > BEAT_W) ? VL_W : BEAT_W;  // beats or elements

  typedef struct packed {
    liq_idx_t idx;
    pip_vl_t  vl;   // issued vl
  } ldq_t;

  // Aligned EG and its place in a segment load's block of NF EGs (pip_lsu_sdi)
  typedef struct packed {
    pip_eg_t    eg;
    logic       seg;
    logic [2:0] nf;
    logic [1:0] eew;
    logic [2:0] pos;
    logic       blk_end;
  } af_t;

  // ---------------------------------------------------------------------------------------
  // Load queue
  // ---------------------------------------------------------------------------------------
  ldq_t            q_in;
  ldq_t            q_head;
  logic            q_valid;
  logic            q_pop;
  logic [QC_W-1:0] unused_q_cnt;
  logic            unused_q_empty;
  logic            unused_q_ready;

  assign q_in.idx = i_push_idx;
  assign q_in.vl  = i_push_vl;

  pip_fifo #(
      .DEPTH     (QD),
      .T         (ldq_t),
      .CHECK_PUSH(1'b1)
  ) u_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push),
      .o_push_ready(unused_q_ready),
      .i_push_data (q_in),
      .o_pop_valid (q_valid),
      .i_pop_ready (q_pop),
      .o_pop_data  (q_head),
      .o_count     (unused_q_cnt),
      .o_full      (o_full),
      .o_empty     (unused_q_empty)
  );

  // Parameters of the load at the queue head
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t              h_sn;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_span_t              h_sp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ LG_DB-1:0] h_o;
  logic      [BEAT_W-1:0] h_r0;
  logic      [BEAT_W-1:0] h_r1;
  logic      [BEAT_W-1:0] h_nbeat;  // beats of a span load's window
  logic      [  NK_W-1:0] h_nreal;
  logic      [  NK_W-1:0] h_ntotal;
  logic      [       1:0] h_ok;
  logic      [       2:0] h_p0;  // block position of a segment load's first aligned EG
  logic      [  EG_W-1:0] h_j0;
  logic                   h_sel;  // strided or indexed segment load

  // Block j0 (EG j0 of every field) starts at aligned EG j0 * NF of the image; the first
  // aligned EG is (vstart * NF * EEW) >> log2 DB.
  assign h_j0 = EG_W'((IMG_W'(h_sn.vstart) << h_sn.eew) >> LG_DB);
  assign h_p0 = 3'(EG_W'(h_sn.ofs_s >> LG_DB) - EG_W'(nf_mul(IMG_W'(h_j0), h_sn.nf)));

  assign h_sn = i_snap[q_head.idx];
  assign h_sel = h_sn.elem && (h_sn.nf != 3'd0);
  assign h_sp = i_span[q_head.idx];
  assign h_o = h_sn.base[LG_DB-1:0];
  assign h_r0 = BEAT_W'(h_sp.s_lo >> LG_DB);
  assign h_r1 = BEAT_W'(h_sp.e_rel >> LG_DB);
  assign h_nbeat = h_r1 - h_r0 + 1'b1;

  always_comb begin
    h_nreal = h_sn.empty ? '0 : NK_W'(h_nbeat);
    if (h_sn.empty) h_ntotal = '0;
    else if (h_o == '0) h_ntotal = NK_W'(h_sp.n_eg);
    else h_ntotal = NK_W'(h_sp.n_eg) + NK_W'(!h_sp.lead);
    // An element load: one slot per element of [vstart, evl).
    if (h_sn.elem) begin
      h_nreal  = h_sn.empty ? '0 : NK_W'(h_sn.evl - h_sn.vstart);
      h_ntotal = h_nreal;
    end
    for (int unsigned p = 0; p < 2; p++) begin
      h_ok[p] = !h_sn.empty && !h_sp.misal && i_page[q_head.idx][p].ok &&
                ((p == 0) || h_sp.two_pages);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Beat stream (B0)
  // ---------------------------------------------------------------------------------------
  logic                      act_r;
  logic       [    NK_W-1:0] k_r;
  logic       [    NK_W-1:0] ntotal_r;
  logic       [    NK_W-1:0] nreal_r;
  logic                      elem_r;
  pip_vl_t                   ei_r;  // element index of the next element (element loads)
  pip_vl_t                   vl_r;
  logic       [         1:0] eew_r;
  logic       [  BEAT_W-1:0] r_r;
  logic       [         1:0] ok_r;
  logic       [   LG_DB-1:0] o_r;
  logic                      lead_r;
  liq_idx_t                  idx_r;
  logic                      seg_r;
  logic       [         2:0] nf_r;
  logic       [         2:0] p0_r;
  logic                      dense_r;  // dense element load: group slots
  logic       [    LS_W-1:0] ls_r;
  logic       [   LG_DB-1:0] gpos_r;  // beat offset of the next element of a dense load
  logic                      sel_r;  // strided or indexed segment load: the aligner ends it
  pip_vl_t                   svs_r;  // its first segment
  pip_vl_t                   sevl_r;  // its end segment (exclusive)
  logic                      sel_end;  // the aligner's slot ends the segment load (B1)

  lsu_dense_t                h_dn;
  logic                      b0_grp;
  logic       [     LG_DB:0] b0_room;
  logic       [    NK_W-1:0] b0_rem;
  logic       [    NK_W-1:0] b0_cnt;
  logic       [     LG_DB:0] b0_end;
  logic                      b0_two;
  logic                      hold_r;  // B1 pushes two EGs: the stream waits one cycle
  logic                      ext_r;  // the second EG of a two-EG group slot is pushed now

  logic                      b0_real;
  logic                      b0_psel;
  logic                      b0_rdb;
  logic                      b0_space;
  logic                      b0_fire;
  logic                      b0_last;
  logic                      load;

  logic       [AF_CNT_W-1:0] af_cnt;
  logic                      b1_valid_r;
  logic                      cand_push;
  logic                      lerr_busy;

  assign b0_real = k_r < nreal_r;
  assign b0_psel = r_r[BEAT_W-1];
  assign b0_rdb = elem_r || (b0_real && ok_r[b0_psel]);
  // A group slot carries the elements of its beat from the next one: min(rest, room).
  assign h_dn = dense_ls(h_sn.ix, h_sn.stride, h_sn.eew, h_sn.base[2:0]);
  assign b0_grp = elem_r && dense_r && i_head_grp;
  assign b0_room = (LG_DB + 1)'(LG_DB'(DB - 1) - gpos_r) >> ls_r;
  assign b0_rem = ntotal_r - k_r;
  assign b0_cnt   = (b0_grp && (b0_rem > NK_W'(b0_room))) ? NK_W'(b0_room) + 1'b1 :
                    (b0_grp ? b0_rem : NK_W'(1));
  // EG end of the slot's bytes: past DB, the slot also starts the next EG.
  assign b0_end = (LG_DB + 1)'(LG_DB'(ei_r << eew_r)) + (LG_DB + 1)'(b0_cnt << eew_r);
  assign b0_two = b0_grp && b0_last && (b0_end > (LG_DB + 1)'(DB));
  // A segment load's slot may end it with two EGs (known in B1 only): room is kept for both.
  assign b0_space = ((AF_CNT_W + 1)'(af_cnt) + (AF_CNT_W + 1)'(b1_valid_r) +
                     (AF_CNT_W + 1)'(ext_r) + (AF_CNT_W + 1)'(b0_two || sel_r)) <
                    (AF_CNT_W + 1)'(AFD);
  // The beat stream stops while the bus-error check holds a candidate or takes one now. A
  // strided or indexed segment load's slot count depends on the beat offsets of its segments,
  // read with the slots' data: the stream releases its next slot only when the aligner's slot
  // does not end the load (sel_end), and B0 never ends such a load itself.
  assign b0_fire  = act_r && b0_space && (!b0_rdb || i_head_valid) && !lerr_busy && !cand_push &&
                    !hold_r && !sel_end;
  assign b0_last = !sel_r && ((k_r + b0_cnt) == ntotal_r);
  assign o_pop = b0_fire && b0_rdb;

  // A new load is taken when idle or in the cycle of the current load's last beat; a load
  // without beats is taken and finished in one cycle.
  assign load = q_valid && (!act_r || (b0_fire && b0_last) || sel_end);
  assign q_pop = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
    end else if (load) begin
      act_r <= h_ntotal != '0;
    end else if ((b0_fire && b0_last) || sel_end) begin
      act_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      k_r      <= '0;
      ntotal_r <= h_ntotal;
      nreal_r  <= h_nreal;
      r_r      <= h_r0;
      ok_r     <= h_ok;
      o_r      <= h_o;
      lead_r   <= h_sp.lead;
      idx_r    <= q_head.idx;
      elem_r   <= h_sn.elem;
      vl_r     <= q_head.vl;
      // a segment load counts image fields from vstart * NF
      ei_r     <= h_sel ? pip_vl_t'(nf_mul(IMG_W'(h_sn.vstart), h_sn.nf)) : h_sn.vstart;
      eew_r    <= h_sn.eew;
      seg_r    <= h_sn.nf != 3'd0;
      sel_r    <= h_sel;
      svs_r    <= h_sn.vstart;
      sevl_r   <= h_sn.evl;
      nf_r     <= h_sn.nf;
      p0_r     <= h_p0;
      dense_r  <= h_sn.elem && h_dn.dense && !h_sel;
      ls_r     <= h_dn.ls;
      gpos_r   <= h_sn.base[LG_DB-1:0] + LG_DB'(h_sn.vstart << h_dn.ls);
    end else if (b0_fire && sel_r) begin
      // a segment load's count only marks its first slot (B1 steps the fields)
      k_r <= NK_W'(1);
    end else if (b0_fire) begin
      k_r    <= k_r + b0_cnt;
      r_r    <= r_r + 1'b1;
      ei_r   <= ei_r + pip_vl_t'(b0_cnt);
      // next element's beat offset (modulo DB): after a group its elements, else one stride
      gpos_r <= gpos_r + (b0_grp ? LG_DB'(b0_cnt << ls_r) : LG_DB'(1 << ls_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= 1'b0;
    else hold_r <= b0_fire && b0_two;
  end

  // ---------------------------------------------------------------------------------------
  // Aligner (B1)
  // ---------------------------------------------------------------------------------------
  logic                  b1_virtual_r;
  logic                  b1_emit_r;
  logic                  b1_first_r;
  logic     [ LG_DB-1:0] b1_o_r;
  logic     [  DLEN-1:0] prev_r;
  logic     [  DLEN-1:0] beat;
  logic     [  DLEN-1:0] prev_eff;
  logic     [2*DLEN-1:0] pair;
  logic     [  DLEN-1:0] eg;
  logic                  b1_err;
  logic                  af_push;
  logic                  b1_elem_r;
  pip_vl_t               b1_ei_r;
  logic     [       1:0] b1_eew_r;
  logic                  b1_elast_r;
  logic                  b1_inbody_r;
  liq_idx_t              b1_idx_r;
  logic     [BEAT_W-1:0] b1_r_r;
  pip_vl_t               b1_vl_r;
  logic     [  DLEN-1:0] acc_r;
  logic     [  DLEN-1:0] e_acc;
  logic                  e_emit;
  logic                  b1_last_r;
  logic                  b1_seg_r;
  logic     [       2:0] b1_nf_r;
  logic     [       2:0] b1_p0_r;
  logic     [       2:0] pos_r;
  logic                  pfresh_r;
  logic     [       2:0] pos;
  af_t                   af_in;
  logic                  b1_grp_r;
  logic     [ LG_DB-1:0] b1_gpos_r;
  pip_vl_t               b1_cnt_r;
  logic     [  LS_W-1:0] b1_ls_r;
  logic                  b1_sel_r;
  pip_vl_t               b1_svs_r;
  pip_vl_t               b1_sevl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= b0_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b0_fire) begin
      b1_elem_r    <= elem_r;
      b1_ei_r      <= ei_r;
      b1_eew_r     <= eew_r;
      b1_elast_r   <= b0_last;
      // An element at or past the issued vl is drained: its bus error is not reported.
      b1_inbody_r  <= !elem_r || (ei_r < vl_r);
      b1_virtual_r <= !b0_rdb;
      b1_emit_r    <= (o_r == '0) || (k_r != '0) || lead_r;
      b1_first_r   <= k_r == '0;
      b1_o_r       <= o_r;
      b1_idx_r     <= idx_r;
      b1_r_r       <= r_r;
      b1_vl_r      <= vl_r;
      b1_last_r    <= b0_last;
      b1_seg_r     <= seg_r;
      b1_nf_r      <= nf_r;
      b1_p0_r      <= p0_r;
      b1_grp_r     <= b0_grp;
      b1_gpos_r    <= gpos_r;
      b1_cnt_r     <= pip_vl_t'(b0_cnt);
      b1_ls_r      <= ls_r;
      b1_sel_r     <= sel_r;
      b1_svs_r     <= svs_r;
      b1_sevl_r    <= sevl_r;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Strided and indexed segment loads (B1): the slot's fields (pip_lsu_lsf); the slot that
  // places the last field of the walk's last segment ends the load (sel_end).
  // ---------------------------------------------------------------------------------------
  pip_vl_t             sl_seg;
  pip_vl_t             sl_t;
  logic    [LG_DB-1:0] sl_p;
  logic    [      3:0] sl_c;
  logic                sl_two;  // the load's last slot also starts one more EG

  pip_lsu_lsf u_lsf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_slot (b1_valid_r && b1_sel_r),
      .i_first(b1_first_r),
      .i_svs  (b1_svs_r),
      .i_sevl (b1_sevl_r),
      .i_t0   (b1_ei_r),
      .i_nf   (b1_nf_r),
      .i_eew  (b1_eew_r),
      .i_ofs  (i_rofs),
      .o_seg  (sl_seg),
      .o_t    (sl_t),
      .o_p    (sl_p),
      .o_c    (sl_c),
      .o_end  (sel_end)
  );

  // Block position of a segment load's aligned EG: p0 for its first, then counting up to
  // NF - 1; a block ends there or with the load's last EG. The second EG of a slot that pushes
  // two (ext_r) follows the first, also when that slot is the load's first.
  assign pos = ((b1_first_r && !ext_r) || pfresh_r) ? b1_p0_r : pos_r;
  // The load's last image EG: ext_r, or the last slot's push unless that slot pushes two.
  logic af_last;
  assign af_last = ext_r || (b1_sel_r ? (sel_end && !sl_two) : b1_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pfresh_r <= 1'b0;
    end else if (af_push) begin
      pfresh_r <= 1'b0;
    end else if (b1_valid_r && b1_first_r) begin
      // the load's first EG is still being assembled (an element segment load may need
      // several slots before it)
      pfresh_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (af_push) pos_r <= af_in.blk_end ? 3'd0 : pos + 1'b1;
  end

  always_comb begin
    af_in.eg      = pip_eg_t'(eg);
    af_in.seg     = b1_seg_r;
    af_in.nf      = b1_nf_r;
    af_in.eew     = b1_eew_r;
    af_in.pos     = pos;
    af_in.blk_end = (pos == b1_nf_r) || af_last;
  end

  assign b1_err = !b1_virtual_r && i_rresp[1];
  assign beat = (b1_virtual_r || b1_err || i_rzero) ? '0 : i_rdata;
  assign prev_eff = b1_first_r ? '0 : prev_r;
  assign pair = {beat, prev_eff};
  assign eg = ext_r ? acc_r :
              (b1_elem_r ? e_acc : ((b1_o_r == '0) ? beat : DLEN'(pair >> {b1_o_r, 3'b000})));
  assign af_push = ext_r || (b1_valid_r && (b1_elem_r ? e_emit : b1_emit_r));

  // Element loads: the slot's elements (one, or a group slot's c elements at beat offsets
  // p + (m << ls)) move to their EG offsets ((i + m) << eew) mod DB: the beat is rotated right
  // by p, compacted (byte (m << eew) + b from byte (m << ls) + b; one element needs no
  // compaction) and rotated left by (i << eew) mod DB. Bytes that wrap past the EG's end
  // belong to the next EG, which they start (e_acc_nxt).
  logic [DLEN-1:0] e_acc_nxt;
  logic [DLEN-1:0] e_slot;

  always_comb begin
    logic [ LG_DB-1:0] egofs;
    logic [ LG_DB-1:0] pofs;
    logic [   LG_DB:0] nb;
    logic [   LG_DB:0] bend;
    logic [  DLEN-1:0] r1;
    logic [  DLEN-1:0] cmp;
    /* verilator lint_off UNUSEDSIGNAL */  // the low half of the doubled word is not used
    logic [2*DLEN-1:0] r2;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [    DB-1:0] mcur;
    logic              wrap;
    // A segment slot is placed like one element of c << eew bytes.
    egofs = LG_DB'((b1_sel_r ? sl_t : b1_ei_r) << b1_eew_r);
    pofs  = b1_sel_r ? sl_p : (b1_grp_r ? b1_gpos_r : i_rofs);
    nb    = b1_sel_r ? (LG_DB + 1)'(sl_c << b1_eew_r) : (LG_DB + 1)'(b1_cnt_r << b1_eew_r);
    bend  = (LG_DB + 1)'(egofs) + nb;
    wrap  = bend > (LG_DB + 1)'(DB);
    r1    = DLEN'({beat, beat} >> {pofs, 3'b000});
    cmp   = b1_grp_r ? dense_compact(r1, b1_eew_r, b1_ls_r) : r1;
    r2    = {cmp, cmp} << {egofs, 3'b000};
    e_slot = r2[2*DLEN-1:DLEN];
    for (int unsigned x = 0; x < DB; x++) begin
      mcur[x] = ((LG_DB + 1)'(x) >= (LG_DB + 1)'(egofs)) && ((LG_DB + 1)'(x) < bend);
      e_acc[8*x+:8] = mcur[x] ? e_slot[8*x+:8] : acc_r[8*x+:8];
    end
    // the slot completes its EG (or the load); its wrapped bytes start the next EG
    e_emit    = (b1_sel_r ? sel_end : b1_elast_r) || (bend >= (LG_DB + 1)'(DB));
    e_acc_nxt = (wrap || (bend == (LG_DB + 1)'(DB))) ? e_slot : e_acc;
    sl_two    = b1_sel_r && sel_end && wrap;
  end

  always_ff @(posedge i_clk) begin
    if (b1_valid_r && b1_elem_r) acc_r <= e_acc_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ext_r <= 1'b0;
    else ext_r <= hold_r || sl_two;
  end

  always_ff @(posedge i_clk) begin
    if (b1_valid_r) prev_r <= beat;
  end

  // ---------------------------------------------------------------------------------------
  // Bus-error check: every errored beat, group slot or body element read is a candidate;
  // pip_lsu_lerr finds its first active body element (the address of an errored narrow read is
  // in its data bits, read table). A group slot is one candidate: its body elements b1_ei_r ..
  // min(b1_ei_r + c, vl) - 1 at the beat's address plus p + (m << ls). The check is idle in
  // the aligner cycle (the stream released the slot only while it was idle and nothing was
  // offered), so the candidate is taken at once.
  // ---------------------------------------------------------------------------------------
  lsu_lcand_t cand;
  logic       b1_cand;
  pip_vl_t    g_end;

  // A segment slot's candidate is its segment at the address of its first field in the beat
  // (the read table gives the beat address).
  assign b1_cand   = b1_valid_r && b1_err && (b1_sel_r ? (sl_seg < b1_vl_r) : b1_inbody_r);
  assign cand_push = b1_cand;
  assign g_end     = ((b1_ei_r + b1_cnt_r) < b1_vl_r) ? (b1_ei_r + b1_cnt_r) : b1_vl_r;

  always_comb begin
    cand.idx   = b1_idx_r;
    cand.elem  = b1_elem_r;
    cand.r     = b1_r_r;
    cand.i     = b1_sel_r ? sl_seg : b1_ei_r;
    cand.ilast = b1_grp_r ? (g_end - 1'b1) : cand.i;
    cand.vl    = b1_vl_r;
    cand.ls    = b1_ls_r;
    if (b1_sel_r) cand.pa = {i_rdata[AXI_ADDR_W-1:LG_DB], sl_p};
    else if (b1_grp_r) cand.pa = {i_rdata[AXI_ADDR_W-1:LG_DB], b1_gpos_r};
    else cand.pa = i_rdata[AXI_ADDR_W-1:0];
    cand.resp = i_rresp;
  end

  pip_lsu_lerr u_lerr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cand_valid(cand_push),
      .i_cand      (cand),
      .o_busy      (lerr_busy),
      .o_hold_idx  (o_hold_idx),
      .i_load_valid(load),
      .i_load_idx  (q_head.idx),
      .i_snap      (i_snap),
      .i_span      (i_span),
      .i_page      (i_page),
      .i_sb        (i_sb),
      .i_sb_head   (i_sb_head),
      .i_v0        (i_v0),
      .o_err_valid (o_err_valid),
      .o_err       (o_err)
  );

  assign o_hold_valid = lerr_busy;

  logic unused_af_ready;
  logic unused_af_full;
  logic unused_af_empty;
  logic af_valid;
  logic af_pop;
  af_t  af_head;

  pip_fifo #(
      .DEPTH     (AFD),
      .T         (af_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_af (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(af_push),
      .o_push_ready(unused_af_ready),
      .i_push_data (af_in),
      .o_pop_valid (af_valid),
      .i_pop_ready (af_pop),
      .o_pop_data  (af_head),
      .o_count     (af_cnt),
      .o_full      (unused_af_full),
      .o_empty     (unused_af_empty)
  );

  pip_lsu_sdi u_sdi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (af_valid),
      .i_in_data   (af_head.eg),
      .i_in_seg    (af_head.seg),
      .i_in_nf     (af_head.nf),
      .i_in_eew    (af_head.eew),
      .i_in_pos    (af_head.pos),
      .i_in_blk_end(af_head.blk_end),
      .o_in_pop    (af_pop),
      .o_out_valid (o_eg_valid),
      .o_out_data  (o_eg_data),
      .i_out_pop   (i_eg_pop)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_real_le_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_r |-> (nreal_r <= ntotal_r) && (ntotal_r <= nreal_r + 1'b1))
  else $error("pip_lsu_lda: beat counts of the load inconsistent");

  a_release_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b0_fire && !sel_r) |-> (k_r < ntotal_r) && (!elem_r || (nreal_r == ntotal_r)))
  else $error("pip_lsu_lda: slot released past the beats or elements of the load");

  a_push_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pip_lsu_lda: load queue overflow");

  a_grp_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b0_fire && elem_r && i_head_grp) |-> dense_r)
  else $error("pip_lsu_lda: group slot of a load that is not dense");

  a_ext_no_b1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ext_r |-> !b1_valid_r)
  else $error("pip_lsu_lda: second EG of a group slot pushed with another slot");

  a_sel_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (b1_valid_r && b1_sel_r) |-> !b1_grp_r)
  else $error("pip_lsu_lda: group slot in a segment load");

  a_sel_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b1_valid_r && b1_sel_r) |-> (b1_idx_r == idx_r) && act_r && sel_r)
  else $error("pip_lsu_lda: segment slot while the stream is on another load");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {act_r, b1_valid_r, i_head_valid, hold_r, ext_r}
  ))
  else $error("pip_lsu_lda: control state unknown");
`endif

endmodule
