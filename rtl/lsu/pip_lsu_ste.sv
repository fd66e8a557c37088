// pip_lsu_ste: element store path. Issued element stores with a body (i_push) enter a 4-entry
// queue. Store access walk: for the store at the queue head, the address generator
// (pip_lsu_eag, requester XW_ST) walks the body [vstart, vl) of the issued vl, translating each
// page again after commit; it runs ahead of the data. Indexed stores start when the index
// reader is idle and take their indices from it (owner XW_ST).
// Element splitter (one element per cycle, in element order): the element's address from the
// generator, its data from the store data head EG of pip_lsu_st (i_sd_*, popped with the EG's
// last body element). Active = vm or the element's v0 bit (read after the data's hazard check).
// An active element makes one W beat (bytes rotated from (i << eew) mod DB to lane pa mod DB,
// WSTRB = its bytes; o_w_push, only while i_w_ready) and a record of one narrow AW (o_er_*, a
// 4-entry queue). A group of a dense store makes one W beat per beat, whatever the mask: its
// elements rotated right to byte 0 from the pair {head EG, previous EG}, expanded (byte
// (m << ls) + b from (m << eew) + b), rotated left to their beat offset; WSTRB = bytes of active
// elements; a beat whose elements end past the head EG first pops the head into the previous-EG
// register (one cycle without a beat); one record of a burst of blen + 1 beats. A piece of a
// strided or indexed segment store (data: the interleaver's image EGs) is stepped like a group
// with stride EEW; an inactive one makes no beat. Records with a transfer are pushed with their
// first beat; records without one (inactive element or piece) when the walk takes the element
// or piece, so a store's ending record never ends it in pip_lsu_wr before this walk has ended.
// The walk's EEW, kind, stride class and vm are registered at its start for the splitter.
module pip_lsu_ste
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Issued element stores with a body
    input  logic                        i_push,
    input  liq_idx_t                    i_push_idx,
    input  pip_vl_t                     i_push_vstart,
    input  pip_vl_t                     i_push_vl,
    input  logic                        i_push_vm,
    output logic                        o_full,
    // LIQ state
    input  lsu_snap_t                   i_snap       [LIQ_DEPTH],
    input  logic       [ LIQ_DEPTH-1:0] i_kill_vec,
    input  logic       [      VLEN-1:0] i_v0,
    // Walk done of pip_lsu_wr in the LIQ (checked against this walk by an assertion)
    input  logic                        i_walk_valid,
    input  liq_idx_t                    i_walk_idx,
    // Index reader (owner XW_ST)
    output lsu_ixreq_t                  o_ix,
    input  lsu_ixrsp_t                  i_ix,
    // Store data-queue head (pip_lsu_st)
    input  logic                        i_sd_valid,
    input  pip_eg_t                     i_sd_data,
    /* verilator lint_off UNUSEDSIGNAL */  // checked by an assertion only
    input  logic       [      EG_W-2:0] i_sd_j,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_sd_pop,
    // W beats into the W queue of pip_lsu_st
    input  logic                        i_w_ready,
    output logic                        o_w_push,
    output logic       [AXI_DATA_W-1:0] o_w_data,
    output logic       [AXI_STRB_W-1:0] o_w_strb,
    // Element records to the write path
    output logic                        o_er_valid,
    output lsu_ewr_t                    o_er,
    input  logic                        i_er_pop,
    // Translation requests of the store access walk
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

  localparam int unsigned QD = 4;
  localparam int unsigned ERD = 4;
  localparam int unsigned DB = DLEN_BYTES;

  typedef struct packed {
    liq_idx_t idx;
    pip_vl_t  vstart;
    pip_vl_t  vl;
    logic     vm;
  } eq_t;

  // ---------------------------------------------------------------------------------------
  // Queue of issued element stores
  // ---------------------------------------------------------------------------------------
  eq_t                     q_in;
  eq_t                     q_head;
  logic                    q_valid;
  logic                    q_pop;
  logic [$clog2(QD+1)-1:0] unused_q_cnt;
  logic                    q_empty;
  logic                    unused_q_ready;

  assign q_in.idx    = i_push_idx;
  assign q_in.vstart = i_push_vstart;
  assign q_in.vl     = i_push_vl;
  assign q_in.vm     = i_push_vm;

  pip_fifo #(
      .DEPTH     (QD),
      .T         (eq_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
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
      .o_empty     (q_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Store access walk
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t h_sn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      run_r;
  logic      start;
  logic      ix_take;
  logic      eag_busy;
  logic      ev;
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: the virtual address is not used here
  lsu_elem_t el;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      e_take;

  assign h_sn             = i_snap[q_head.idx];
  assign start            = q_valid && !run_r && !eag_busy && (!h_sn.ix || i_ix.ready);

  assign o_ix.start       = start && h_sn.ix;
  assign o_ix.stop        = 1'b0;
  assign o_ix.take        = ix_take;
  assign o_ix.walk.idx    = q_head.idx;
  assign o_ix.walk.ix_reg = h_sn.ix_reg;
  assign o_ix.walk.ix_eew = h_sn.ix_eew;
  assign o_ix.walk.first  = q_head.vstart;
  assign o_ix.walk.fin    = q_head.vl;

  pip_lsu_eag u_eag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_ix        (h_sn.ix),
      .i_base      (h_sn.base),
      .i_stride    (h_sn.stride),
      .i_first     (q_head.vstart),
      .i_end       (q_head.vl),
      .i_eew       (h_sn.eew),
      .i_nf        (h_sn.nf),
      .i_store     (1'b1),
      .i_priv      (h_sn.priv),
      .i_idx       (q_head.idx),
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (e_take && el.last) begin
      run_r <= 1'b0;
    end else if (start) begin
      run_r <= 1'b1;
    end
  end

  assign q_pop = e_take && el.last;

  // Constants of the walk, loaded at its start from the queue head and its LIQ entry (which
  // stay unchanged until the walk ends): the splitter's take decision starts at these flops,
  // not behind the queue's read multiplexer and the LIQ entry multiplexer.
  logic       [     1:0] eew_r;
  logic                  seg_r;  // strided or indexed segment store: pieces, image EGs
  logic       [LS_W-1:0] ls_r;  // stride class of the beat's elements (a segment: EEW)
  logic                  vm_r;
  lsu_dense_t            h_dn;

  assign h_dn = dense_ls(h_sn.ix, h_sn.stride, h_sn.eew, h_sn.base[2:0]);

  always_ff @(posedge i_clk) begin
    if (start) begin
      eew_r <= h_sn.eew;
      seg_r <= h_sn.elem && (h_sn.nf != 3'd0);
      ls_r  <= (h_sn.elem && (h_sn.nf != 3'd0)) ? LS_W'(h_sn.eew) : h_dn.ls;
      vm_r  <= q_head.vm;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Element splitter
  // ---------------------------------------------------------------------------------------
  logic                  active;
  logic                  er_full;
  logic     [ LG_DB-1:0] egofs;
  logic     [ LG_DB-1:0] nxt;
  logic     [ LG_DB-1:0] rot;
  /* verilator lint_off UNUSEDSIGNAL */  // the low half of the doubled word is not used
  logic     [2*DLEN-1:0] twice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    DB-1:0] emask;
  lsu_ewr_t              er_in;

  logic                  s_take;  // single element taken
  logic                  g_take;  // last beat of a group: the group is taken

  assign active = vm_r || i_v0[ELEM_W'(el.i)];
  assign s_take = run_r && ev && !el.grp && !seg_r && i_sd_valid && (!active || i_w_ready) &&
                  !er_full;
  assign e_take = s_take || g_take;
  assign egofs = LG_DB'(el.i << eew_r);
  assign nxt = LG_DB'((el.i + 1'b1) << eew_r);
  // The EG's last body element pops it: the next element starts a new EG, or this is the last.
  logic s_pop;
  logic g_pop;
  assign s_pop    = s_take && ((nxt == '0) || el.last);
  assign o_sd_pop = s_pop || g_pop;

  // Data rotated left by (pa - egofs) mod DB bytes: byte egofs lands on lane pa mod DB.
  assign rot    = el.pa[LG_DB-1:0] - egofs;
  assign twice  = {DLEN'(i_sd_data), DLEN'(i_sd_data)} << {rot, 3'b000};
  assign emask  = DB'(((1 << (1 << eew_r)) - 1) << el.pa[LG_DB-1:0]);

  // ---------------------------------------------------------------------------------------
  // Group beats of a dense store
  // ---------------------------------------------------------------------------------------
  localparam int unsigned VW = (VLEN + 31) / 32;  // 32-bit words of v0

  pip_vl_t             t_r;  // segment store: image field of the next piece's first field
  logic                g_act_r;  // inside a group: g_i_r, g_rem_r, g_pos_r are current
  pip_vl_t             g_i_r;
  pip_vl_t             g_rem_r;
  logic    [LG_DB-1:0] g_pos_r;
  logic                sp_r;  // the beat's first elements are in the previous EG
  logic    [ DLEN-1:0] prev_r;
  pip_vl_t             g_i;
  pip_vl_t             g_rem;
  logic    [LG_DB-1:0] g_pos;
  logic    [  LG_DB:0] g_room;
  pip_vl_t             g_c;
  logic    [LG_DB-1:0] g_egofs;
  logic    [  LG_DB:0] g_bend;
  logic                g_here;
  logic                g_first;
  logic                g_strad;
  logic                g_beat;
  logic                g_spl;  // straddle pop: head EG into the previous-EG register
  logic                g_nt;  // piece of an inactive segment: no transfer
  logic    [ DLEN-1:0] g_data;
  logic    [   DB-1:0] g_strb;
  logic    [   DB-1:0] g_act;  // v0 bits of the beat's elements

  // A segment piece (cnt fields from image field t_r) is stepped like a group of a walk with
  // stride EEW: the expansion is the identity and its beats hold consecutive image bytes. A
  // piece of an inactive segment makes no beat (its image bytes are consumed all the same).
  assign g_here = run_r && ev && (el.grp || seg_r);
  assign g_first = !g_act_r;
  assign g_i = g_act_r ? g_i_r : (seg_r ? t_r : el.i);
  assign g_rem = g_act_r ? g_rem_r : el.cnt;
  assign g_pos = g_act_r ? g_pos_r : el.pa[LG_DB-1:0];
  assign g_room = (LG_DB + 1)'(LG_DB'(DB - 1) - g_pos) >> ls_r;
  assign g_c = (g_rem > pip_vl_t'(g_room)) ? pip_vl_t'(g_room) + 1'b1 : g_rem;
  assign g_egofs = LG_DB'(g_i << eew_r);
  assign g_bend = (LG_DB + 1)'(g_egofs) + (LG_DB + 1)'(g_c << eew_r);
  assign g_strad = !sp_r && (g_bend > (LG_DB + 1)'(DB));
  // A straddling beat pops the head EG first. A beat of a transfer (a group, a piece of an
  // active segment) needs the W queue, and its first beat, which pushes the record, the
  // element-record queue. A piece without a transfer pushes its record with its last beat, so
  // each of its beats waits while the element-record queue is full.
  assign g_spl = g_here && g_strad && i_sd_valid;
  assign g_nt = seg_r && !active;
  assign g_beat  = g_here && !g_strad && i_sd_valid && (g_nt || i_w_ready) &&
                   (!er_full || (!g_nt && !g_first));
  assign g_take = g_beat && (g_c == g_rem);
  assign g_pop = g_spl || (g_beat && ((g_bend[LG_DB-1:0] == '0) || (el.last && g_take)));

  always_comb begin
    logic [2*DLEN-1:0] pair;
    logic [  DLEN-1:0] r1;
    logic [  DLEN-1:0] ex;
    logic [  DLEN-1:0] mb;
    logic [  DLEN-1:0] exm;
    /* verilator lint_off UNUSEDSIGNAL */  // the low halves of the doubled words are not used
    logic [2*DLEN-1:0] w2;
    logic [2*DLEN-1:0] m2;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [VW*32+31:0] v0w;
    logic [      63:0] v64;
    logic [ELEM_W-1:0] vi;
    vi = ELEM_W'(g_i);
    v0w = (VW * 32 + 32)'(i_v0);
    v64 = v0w[32*(vi>>5)+:64];
    g_act = DB'(v64 >> vi[4:0]);
    pair = {DLEN'(i_sd_data), sp_r ? prev_r : DLEN'(i_sd_data)};
    r1 = DLEN'(pair >> {g_egofs, 3'b000});
    ex = dense_expand(r1, eew_r, ls_r);
    w2 = {ex, ex} << {g_pos, 3'b000};
    for (int unsigned x = 0; x < DB; x++) begin
      logic [LG_DB-1:0] m;
      m = LG_DB'(x >> eew_r);
      mb[8*x+:8] = {8{(pip_vl_t'(m) < g_c) && (seg_r ? active : (vm_r || g_act[m]))}};
    end
    exm = dense_expand(mb, eew_r, ls_r);
    m2 = {exm, exm} << {g_pos, 3'b000};
    g_data = w2[2*DLEN-1:DLEN];
    for (int unsigned x = 0; x < DB; x++) g_strb[x] = m2[DLEN+8*x];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_act_r <= 1'b0;
      sp_r    <= 1'b0;
    end else begin
      if (g_take) g_act_r <= 1'b0;
      else if (g_beat) g_act_r <= 1'b1;
      if (g_spl) sp_r <= 1'b1;
      else if (g_beat) sp_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (g_beat) begin
      g_i_r   <= g_i + g_c;
      g_rem_r <= g_rem - g_c;
      g_pos_r <= g_pos + LG_DB'(g_c << ls_r);
    end
    if (start) t_r <= pip_vl_t'(nf_mul(IMG_W'(q_head.vstart), h_sn.nf));
    else if (g_take) t_r <= g_i + g_c;
    if (g_spl) prev_r <= DLEN'(i_sd_data);
  end

  assign o_w_push = (s_take && active) || (g_beat && (!seg_r || active));
  assign o_w_data = g_beat ? g_data : twice[2*DLEN-1:DLEN];
  assign o_w_strb = g_beat ? g_strb : emask;

  // Element records. A record with a transfer is pushed with its first beat (its AW goes ahead
  // of its W beats; a burst has more beats than the W queue holds); its descriptor ends with
  // the beat made when the walk takes the element or piece. A record without a transfer is
  // pushed in the cycle the walk takes its element or piece. So the record that ends a store
  // marks it walked in the LIQ only after this walk has ended: the store's completion and the
  // release of its LIQ entry, which the walk reads through i_snap, follow the walk.
  logic er_push;
  assign er_push = s_take || (g_nt ? g_take : (g_beat && g_first));

  always_comb begin
    er_in.pa     = (el.grp || seg_r) ? {el.pa[AXI_ADDR_W-1:LG_DB], LG_DB'(0)} : el.pa;
    er_in.eew    = eew_r;
    er_in.active = el.grp || active;
    er_in.last   = el.last;
    er_in.idem   = el.pg.idem;
    er_in.cache  = el.pg.cache;
    er_in.grp    = el.grp || seg_r;
    er_in.blen   = el.blen;
  end

  logic [$clog2(ERD+1)-1:0] unused_er_cnt;
  logic                     er_empty;
  logic                     unused_er_ready;

  pip_fifo #(
      .DEPTH     (ERD),
      .T         (lsu_ewr_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_er (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(er_push),
      .o_push_ready(unused_er_ready),
      .i_push_data (er_in),
      .o_pop_valid (o_er_valid),
      .i_pop_ready (i_er_pop),
      .o_pop_data  (o_er),
      .o_count     (unused_er_cnt),
      .o_full      (er_full),
      .o_empty     (er_empty)
  );

  assign o_busy = !q_empty || !er_empty || eag_busy;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Checker state: the record that ends the store at the queue head has been pushed; W beats
  // made of the current group or piece before this cycle; the queue head was the same store in
  // the previous cycle.
  logic       a_end_r;
  logic [4:0] a_beats_r;
  logic       a_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_end_r   <= 1'b0;
      a_beats_r <= '0;
      a_held_r  <= 1'b0;
    end else begin
      if (q_pop) a_end_r <= 1'b0;
      else if (er_push && er_in.last) a_end_r <= 1'b1;
      if (g_take) a_beats_r <= '0;
      else if (g_beat) a_beats_r <= a_beats_r + 1'b1;
      a_held_r <= q_valid && !q_pop;
    end
  end

  a_end_nt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (er_push && er_in.last && !er_in.active) |-> q_pop)
  else $error("pip_lsu_ste: a record without a transfer ends a store before its walk ends");

  a_end_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_pop |-> (a_end_r || (er_push && er_in.last)))
  else $error("pip_lsu_ste: walk ended without the record that ends its store");

  a_end_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_end_r |-> !er_push)
  else $error("pip_lsu_ste: record pushed after the record that ended its store");

  a_grp_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (g_take && !g_nt) |-> (a_beats_r == 5'(el.blen)))
  else $error("pip_lsu_ste: W beats of a group or piece differ from its burst length");

  a_walk_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> !(q_valid && (q_head.idx == i_walk_idx)))
  else $error("pip_lsu_ste: store marked walked in the LIQ while its element walk runs");

  a_snap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_held_r |-> $stable(h_sn))
  else $error("pip_lsu_ste: LIQ entry of the walked store changed (released during its walk)");

  a_active_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e_take && active) |-> !el.misal && el.pg.ok)
  else $error("pip_lsu_ste: active store element on a page that is not ok after commit");

  a_sd_eg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_take |-> (i_sd_j == (EG_W - 1)'((IMG_W'(el.i) << eew_r) >> LG_DB)))
  else $error("pip_lsu_ste: element paired with the data of another EG");

  a_sd_eg_grp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (g_beat && !seg_r) |->
      (i_sd_j == (EG_W - 1)'((IMG_W'(pip_vl_t'(g_i + g_c - 1'b1)) << eew_r) >> LG_DB)))
  else $error("pip_lsu_ste: group beat paired with the data of another EG");

  a_grp_dense :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (g_here && !seg_r) |-> h_dn.dense && !el.misal)
  else $error("pip_lsu_ste: group of a store that is not dense");

  a_seg_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (g_here && seg_r) |-> el.seg && !el.grp && (el.cnt != '0))
  else $error("pip_lsu_ste: segment store output that is not a piece");

  a_walk_const :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r |-> (eew_r == h_sn.eew) && (vm_r == q_head.vm) &&
              (seg_r == (h_sn.elem && (h_sn.nf != 3'd0))) &&
              (ls_r == (seg_r ? LS_W'(h_sn.eew) : h_dn.ls)))
  else $error("pip_lsu_ste: registered walk constants differ from the walked store");

  a_elem_in_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_r && ev) |-> (el.i >= q_head.vstart) && (el.i < q_head.vl))
  else $error("pip_lsu_ste: element outside the body of the store");

  a_push_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (i_push_vstart < i_push_vl))
  else $error("pip_lsu_ste: element store without a body");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {run_r, q_valid, ev, i_sd_valid, i_w_ready}
  ))
  else $error("pip_lsu_ste: control state unknown");
`endif

endmodule
