// pip_lsu_eag: element address generator of an element (strided or indexed) access. Walks the
// elements [i_first, i_end) in order. Strided: the first address is i_base, or, with
// i_first > 0, i_base + i_first * i_stride by Horner's scheme over the VL_W bits of i_first (one
// shift and 64-bit add per cycle, then one cycle for the base); then plus i_stride per element.
// No multiplier. Indexed (i_ix): E0 is loaded with i_base + i_ix_index (one 64-bit add) when
// the index reader shows the next element's index (i_ix_valid, taken by o_ix_take).
// E0: a misaligned element needs no translation; otherwise the one-page translation cache
//   (invalidated at i_start) must hit. A miss raises a registered request (o_xreq_*, held until
//   i_xreq_take); its response (i_xrsp_valid) fills the cache and E0 hits in the next cycle.
// Dense walk (dense_ls): on a hit of an ok idempotent page E0 takes the elements up to the end
//   of the aligned 16-beat block as one group (o_elem.grp, cnt, blen); faulting and device
//   elements stay single.
// Segment walk (i_nf != 0): elements are segments of NF * EEW bytes, each cut into pieces at
//   the 16-beat block boundaries (so a segment on two pages is translated on both); one piece
//   per output (seg, sfirst, cnt = fields, blen = beats - 1); a misaligned segment is one piece.
// E1 (o_valid, o_elem): registered output, taken by i_take; one output per cycle while the
//   cache hits. i_stop ends the walk; the generator drains (o_busy) until the response of a
//   request the port took before or in the stop cycle, unless that response arrives in the stop
//   cycle. A kill of the walked entry (i_kill_vec) ends it at once (the translation tracker
//   drops the response). o_busy: a walk, a drain or an untaken output; i_start only when idle.
module pip_lsu_eag
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Walk control
    input  logic                      i_start,
    input  logic                      i_ix,
    input  logic      [     XLEN-1:0] i_base,
    input  logic      [     XLEN-1:0] i_stride,
    input  pip_vl_t                   i_first,
    input  pip_vl_t                   i_end,
    input  logic      [          1:0] i_eew,
    input  logic      [          2:0] i_nf,
    input  logic                      i_store,
    input  logic      [          1:0] i_priv,
    input  liq_idx_t                  i_idx,
    input  logic                      i_stop,
    input  logic      [LIQ_DEPTH-1:0] i_kill_vec,
    output logic                      o_busy,
    // Index stream of an indexed walk (pip_lsu_ixr)
    input  logic                      i_ix_valid,
    input  logic      [     XLEN-1:0] i_ix_index,
    output logic                      o_ix_take,
    // Elements
    output logic                      o_valid,
    output lsu_elem_t                 o_elem,
    input  logic                      i_take,
    // Translation requests and responses
    output logic                      o_xreq_valid,
    output logic      [    VPN_W-1:0] o_xreq_vpn,
    output logic                      o_xreq_store,
    output logic      [          1:0] o_xreq_priv,
    output liq_idx_t                  o_xreq_idx,
    input  logic                      i_xreq_take,
    input  logic                      i_xrsp_valid,
    input  lsu_page_t                 i_xrsp
);

  localparam int unsigned BIT_W = $clog2(VL_W);
  localparam int unsigned BLK = 1 << LG_BLK;
  localparam int unsigned CW = (VL_W > LG_BLK + 1) ? VL_W : LG_BLK + 1;  // element counts

  typedef enum logic [2:0] {
    S_IDLE,
    S_MUL,   // Horner's scheme: acc = first * stride
    S_BASE,  // address of the first element = base + acc
    S_RUN,
    S_DRAIN  // stopped with a translation response still to come
  } state_e;

  state_e                 st_r;
  logic       [ XLEN-1:0] acc_r;
  logic       [BIT_W-1:0] bit_r;
  pip_vl_t                first_r;
  pip_vl_t                cur_r;
  pip_vl_t                end_r;
  logic       [ XLEN-1:0] va_r;
  logic       [ XLEN-1:0] base_r;
  logic       [ XLEN-1:0] stride_r;
  logic       [      1:0] eew_r;
  logic                   store_r;
  logic                   ix_r;  // indexed walk
  logic                   va_ok_r;  // E0 holds an address (always, for a strided walk)
  logic       [      1:0] priv_r;
  liq_idx_t               idx_r;
  logic                   c_valid_r;
  logic       [VPN_W-1:0] c_vpn_r;
  lsu_page_t              c_pg_r;
  logic                   rq_pend_r;  // request raised, not yet taken by the port
  logic                   rsp_wait_r;  // request taken, response not yet received
  logic       [VPN_W-1:0] rq_vpn_r;
  logic                   out_valid_r;
  lsu_elem_t              out_r;
  logic                   dense_r;  // dense walk: groups per block
  logic       [ LS_W-1:0] ls_r;
  lsu_dense_t             dn;
  logic                   seg_r;  // segment walk
  logic       [      2:0] nf_r;
  logic       [ XLEN-1:0] sva_r;  // address of the current segment
  logic       [      6:0] pofs_r;  // bytes of the current segment before the piece in E0

  logic                   killed;
  logic                   misal;
  logic                   hit;
  logic                   adv;
  logic                   miss;
  logic                   last;
  logic                   drain;
  logic                   e0_ok;
  logic                   ld_va;

  assign killed = (st_r != S_IDLE || out_valid_r) && i_kill_vec[idx_r];

  always_comb begin
    case (eew_r)
      2'd0:    misal = 1'b0;
      2'd1:    misal = va_r[0];
      2'd2:    misal = |va_r[1:0];
      default: misal = |va_r[2:0];
    endcase
  end

  assign hit = c_valid_r && (c_vpn_r == va_r[XLEN-1:PAGE_OFS_W]);

  // ---------------------------------------------------------------------------------------
  // Group of a dense walk: the elements from cur_r up to the end of the 16-beat block of va_r
  // (all on the cached page). When the group ends at the block end, the next element is at
  // the same offset modulo the stride in the next block (the stride divides the block).
  // ---------------------------------------------------------------------------------------
  logic    [LG_BLK-1:0] a_blk;
  logic    [    CW-1:0] room;
  logic    [    CW-1:0] rem;
  pip_vl_t              g_cnt;
  logic    [LG_BLK-1:0] g_lastb;
  logic    [       3:0] g_blen;
  logic                 grp;
  logic    [  XLEN-1:0] va_blk_nxt;
  logic    [LG_BLK-1:0] smask;

  assign grp = dense_r && hit && c_pg_r.ok && c_pg_r.idem;
  assign a_blk = va_r[LG_BLK-1:0];
  assign room = CW'(LG_BLK'(BLK - 1) - a_blk) >> ls_r;
  assign rem = CW'(end_r - cur_r);
  // room + 1 elements fit in the block; the group is min(rem, room + 1)
  assign g_cnt = (rem <= room) ? pip_vl_t'(rem) : pip_vl_t'(room + 1'b1);
  assign g_lastb = a_blk + LG_BLK'(LG_BLK'(g_cnt - 1'b1) << ls_r);
  assign g_blen = 4'(g_lastb[LG_BLK-1:LG_DB] - a_blk[LG_BLK-1:LG_DB]);
  assign smask = LG_BLK'((1 << ls_r) - 1);
  assign va_blk_nxt = {va_r[XLEN-1:LG_BLK] + 1'b1, a_blk & smask};

  // ---------------------------------------------------------------------------------------
  // Piece of a segment walk: the segment's bytes from va_r up to the segment's end or the end
  // of the 16-beat block, whichever is first (the whole segment when it is misaligned).
  // ---------------------------------------------------------------------------------------
  logic    [      6:0] s_bytes;  // NF * EEW
  logic    [      6:0] s_left;  // bytes of the segment from va_r
  logic    [ LG_BLK:0] b_room;  // bytes to the end of the block
  logic    [      6:0] p_nb;  // bytes of the piece
  logic                p_end;  // the piece ends the segment
  logic    [      3:0] p_blen;
  pip_vl_t             p_cnt;
  logic    [LG_DB-1:0] p_lo;  // beat offset of the piece, rounded down to EEW

  assign s_bytes = 7'({4'd0, nf_r} + 7'd1) << eew_r;
  assign s_left = s_bytes - pofs_r;
  assign b_room = (LG_BLK + 1)'(BLK) - (LG_BLK + 1)'(a_blk);
  assign p_nb = (misal || ((LG_BLK + 1)'(s_left) <= b_room)) ? s_left : 7'(b_room);
  assign p_end = p_nb == s_left;
  // Beats of the piece; a misaligned segment (never read: zero slots) counts from its address
  // rounded down to EEW, as the load aligner counts its fields.
  assign p_lo    = va_r[LG_DB-1:0] & ~LG_DB'((1 << eew_r) - 1);
  assign p_blen  = 4'((7'(p_lo) + p_nb - 7'd1) >> LG_DB);
  assign p_cnt = pip_vl_t'(7'(p_nb >> eew_r));

  always_comb begin
    if (grp) last = CW'(g_cnt) == rem;
    else if (seg_r) last = p_end && ((cur_r + 1'b1) == end_r);
    else last = (cur_r + 1'b1) == end_r;
  end
  assign e0_ok = !ix_r || va_ok_r;
  assign adv = (st_r == S_RUN) && e0_ok && (misal || hit) && (!out_valid_r || i_take);
  assign miss = (st_r == S_RUN) && e0_ok && !misal && !hit && !rq_pend_r && !rsp_wait_r;
  // Indexed: E0 takes the next element's index when it is empty or moves on (not past the end).
  // A segment walk takes the next index only when E0 moves past the segment's last piece.
  assign ld_va = (st_r == S_RUN) && ix_r && !killed && !i_stop && i_ix_valid &&
                 (!va_ok_r || (adv && !last && (!seg_r || p_end)));
  assign o_ix_take = ld_va;
  // A stop leaves a response to come, and the generator drains it, when the port takes the
  // request in the stop cycle, or took it earlier and its response does not arrive in the stop
  // cycle. A response of the stop cycle ends the wait (the port never answers a request in the
  // cycle it takes it, so the two terms never meet).
  assign drain = (rsp_wait_r && !i_xrsp_valid) || (rq_pend_r && i_xreq_take);

  // ---------------------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r <= S_IDLE;
    end else if (killed) begin
      st_r <= S_IDLE;
    end else begin
      case (st_r)
        S_IDLE: begin
          if (i_start && (i_first < i_end)) st_r <= (i_ix || i_first == '0) ? S_RUN : S_MUL;
        end
        S_MUL: begin
          if (i_stop) st_r <= S_IDLE;
          else if (bit_r == '0) st_r <= S_BASE;
        end
        S_BASE:  st_r <= i_stop ? S_IDLE : S_RUN;
        S_RUN: begin
          if (i_stop) st_r <= drain ? S_DRAIN : S_IDLE;
          else if (adv && last) st_r <= S_IDLE;
        end
        default: if (i_xrsp_valid) st_r <= S_IDLE;
      endcase
    end
  end

  assign dn = dense_ls(i_ix, i_stride, i_eew, i_base[2:0]);

  always_ff @(posedge i_clk) begin
    if ((st_r == S_IDLE) && i_start) begin
      first_r  <= i_first;
      end_r    <= i_end;
      base_r   <= i_base;
      stride_r <= i_stride;
      eew_r    <= i_eew;
      store_r  <= i_store;
      ix_r     <= i_ix;
      priv_r   <= i_priv;
      idx_r    <= i_idx;
      acc_r    <= '0;
      bit_r    <= BIT_W'(VL_W - 1);
      cur_r    <= i_first;
      va_r     <= i_base;
      dense_r  <= dn.dense && (i_nf == 3'd0);
      ls_r     <= dn.ls;
      seg_r    <= i_nf != 3'd0;
      nf_r     <= i_nf;
      sva_r    <= i_base;
      pofs_r   <= '0;
    end else if (st_r == S_MUL) begin
      acc_r <= {acc_r[XLEN-2:0], 1'b0} + (first_r[bit_r] ? stride_r : '0);
      bit_r <= bit_r - 1'b1;
    end else if (st_r == S_BASE) begin
      va_r  <= base_r + acc_r;
      sva_r <= base_r + acc_r;
    end else if (seg_r) begin
      // Segment walk: the next piece of the segment, or the next segment.
      if (adv && p_end) cur_r <= cur_r + 1'b1;
      if (adv) pofs_r <= p_end ? 7'd0 : pofs_r + p_nb;
      if (ld_va) begin
        va_r  <= base_r + i_ix_index;
        sva_r <= base_r + i_ix_index;
      end else if (adv && !p_end) begin
        va_r <= va_r + XLEN'(p_nb);
      end else if (adv && !ix_r) begin
        va_r  <= sva_r + stride_r;
        sva_r <= sva_r + stride_r;
      end
    end else begin
      if (adv) cur_r <= cur_r + (grp ? g_cnt : pip_vl_t'(1));
      if (ld_va) va_r <= base_r + i_ix_index;
      else if (adv && grp) va_r <= va_blk_nxt;
      else if (adv && !ix_r) va_r <= va_r + stride_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      va_ok_r <= 1'b0;
    end else if ((st_r == S_IDLE) && i_start) begin
      va_ok_r <= 1'b0;
    end else if (ld_va) begin
      va_ok_r <= 1'b1;
    end else if (adv && (!seg_r || p_end)) begin
      // a segment's second piece follows from the address in E0
      va_ok_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Translation cache and request
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r  <= 1'b0;
      rq_pend_r  <= 1'b0;
      rsp_wait_r <= 1'b0;
    end else if (killed || ((st_r == S_IDLE) && i_start)) begin
      c_valid_r  <= 1'b0;
      rq_pend_r  <= 1'b0;
      rsp_wait_r <= 1'b0;
    end else begin
      if (miss && !i_stop) rq_pend_r <= 1'b1;
      else if (rq_pend_r && (i_xreq_take || i_stop)) rq_pend_r <= 1'b0;
      if (rq_pend_r && i_xreq_take) rsp_wait_r <= 1'b1;
      else if (i_xrsp_valid) rsp_wait_r <= 1'b0;
      if (i_xrsp_valid) c_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (miss) rq_vpn_r <= va_r[XLEN-1:PAGE_OFS_W];
    if (i_xrsp_valid) begin
      c_vpn_r <= rq_vpn_r;
      c_pg_r  <= i_xrsp;
    end
  end

  assign o_xreq_valid = rq_pend_r;
  assign o_xreq_vpn   = rq_vpn_r;
  assign o_xreq_store = store_r;
  assign o_xreq_priv  = priv_r;
  assign o_xreq_idx   = idx_r;

  // ---------------------------------------------------------------------------------------
  // Output register E1
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (killed || i_stop) begin
      out_valid_r <= 1'b0;
    end else if (adv) begin
      out_valid_r <= 1'b1;
    end else if (i_take) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      out_r.i      <= cur_r;
      out_r.va     <= va_r;
      out_r.pa     <= AXI_ADDR_W'({c_pg_r.ppn, va_r[PAGE_OFS_W-1:0]});
      out_r.misal  <= misal;
      out_r.pg     <= misal ? '0 : c_pg_r;
      out_r.last   <= last;
      out_r.grp    <= grp;
      out_r.cnt    <= grp ? g_cnt : (seg_r ? p_cnt : pip_vl_t'(1));
      out_r.blen   <= grp ? g_blen : (seg_r ? p_blen : 4'd0);
      out_r.seg    <= seg_r;
      out_r.sfirst <= pofs_r == '0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_elem  = out_r;
  assign o_busy  = (st_r != S_IDLE) || out_valid_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("pip_lsu_eag: walk started while busy");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("pip_lsu_eag: element taken while none is shown");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xrsp_valid |-> rsp_wait_r)
  else $error("pip_lsu_eag: translation response without a request in flight");

  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xreq_take |-> rq_pend_r)
  else $error("pip_lsu_eag: translation request taken while none is raised");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rq_pend_r && rsp_wait_r))
  else $error("pip_lsu_eag: more than one translation request in flight");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_xreq_valid && !i_xreq_take && !i_stop && !killed) |=> o_xreq_valid && $stable(
      o_xreq_vpn
  ))
  else $error("pip_lsu_eag: translation request changed before it was taken");

  a_ix_take_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ix_take |-> ix_r && i_ix_valid)
  else $error("pip_lsu_eag: index taken outside an indexed walk");

  a_grp_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (adv && grp) |-> (g_cnt != '0) && (g_cnt <= pip_vl_t'(end_r - cur_r)) &&
                     (g_lastb >= a_blk))
  else $error("pip_lsu_eag: group outside the walk or the block");

  a_grp_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (adv && grp) |-> !misal)
  else $error("pip_lsu_eag: misaligned element in a dense walk");

  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (adv && seg_r && !misal) |-> ((LG_BLK + 1)'(a_blk) + (LG_BLK + 1)'(p_nb) <=
                                  (LG_BLK + 1)'(BLK)) && (p_nb != '0))
  else $error("pip_lsu_eag: segment piece crosses a 16-beat block or is empty");

  a_piece_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (adv && seg_r) |-> ((p_nb & 7'((1 << eew_r) - 1)) == '0))
  else $error("pip_lsu_eag: segment piece of a partial field");

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {st_r, out_valid_r, rq_pend_r, rsp_wait_r, va_ok_r, i_start, i_take, i_stop}
  ))
  else $error("pip_lsu_eag: control state unknown");

  // Responses still to come, counted at the port: requests taken minus responses received. A
  // kill of the walked entry clears it (the translation tracker drops those responses); a
  // start or a stop does not, so a response left behind by a walk shows here.
  logic [1:0] due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) due_r <= '0;
    else if (killed) due_r <= '0;
    else due_r <= due_r + 2'(i_xreq_take) - 2'(i_xrsp_valid);
  end

  a_due_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r == {1'b0, rsp_wait_r})
  else $error("pip_lsu_eag: responses to come differ from the response awaited");

  a_drain_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_r == S_DRAIN) |-> (due_r == 2'd1) && !rq_pend_r && !out_valid_r)
  else $error("pip_lsu_eag: draining with no translation response to come");

  a_stop_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((st_r == S_RUN) && i_stop && !killed) |=> (st_r == S_DRAIN) == (due_r != '0))
  else $error("pip_lsu_eag: a stop drains exactly when a translation response is to come");

  a_none_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((st_r != S_RUN) && (st_r != S_DRAIN)) |-> !rq_pend_r && (due_r == '0))
  else $error("pip_lsu_eag: idle or in setup with a translation request or response to come");

  a_adv_none_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adv |-> !rq_pend_r && !rsp_wait_r)
  else $error("pip_lsu_eag: element left E0 with its page's translation in flight");
`endif

endmodule
