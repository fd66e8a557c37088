// pip_lsu_ixr: index reader of indexed accesses. One index stream per element walker (XW_*):
// the check walk, the load access walk and the store access walk each read the index EGs of
// their own walk, so walks of different instructions overlap. The streams share the VRF read
// port RQ_LSU_IX (o_rreq: role ROLE_VS2, sb_id = i_sb_head when loaded, held until i_rgnt),
// store stream first, then load, then check (the access walks are of older instructions).
// Start: i_req[w].start with i_req[w].walk while o_rsp[w].ready (stream w idle). The index EGs
//   of [first, fin) are requested in increasing order while one of IXQ_DEPTH = VRF_RD_LAT + 2
//   credits of the stream is free; data arrive VRF_RD_LAT cycles after the grant into the
//   stream's queue. Extraction: one element per cycle from the queue head into a two-slot
//   output ring while a slot is free at the start of the cycle; the oldest slot is shown
//   (o_rsp[w].valid, .index, in the cycle after its extraction) and taken by i_req[w].take,
//   which reaches only the ring's read side, never the extraction, the pop or the credits.
// Check stream: an index word is requested only once the scheduler reports that no live
//   writer still has to write it (o_ixq_* the next word, registered; i_ixq_wait one cycle
//   later): at most one EG per two cycles. After a stop (trap element) it goes on querying the
//   words left without reading them, so the access walks read only written index words; the
//   stream is busy until the last word is reported written.
// Stop or a kill of the walked entry: the stream's queue and output are cleared, no further
//   request; a held request stays until granted and the data of every read of the stream in
//   flight is dropped; the stream is not ready until then.
module pip_lsu_ixr
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Walks and indices, one stream per element walker (XW_*)
    input  lsu_ixreq_t                    i_req      [NXW],
    output lsu_ixrsp_t                    o_rsp      [NXW],
    input  logic          [LIQ_DEPTH-1:0] i_kill_vec,
    output logic                          o_busy,
    // Index readiness query of the check stream (pip_sched, answer registered)
    output logic                          o_ixq_valid,
    output pip_word_t                     o_ixq_word,
    input  logic                          i_ixq_wait,
    // VRF read port RQ_LSU_IX
    input  pip_sbid_t                     i_sb_head,
    output pip_vrf_rreq_t                 o_rreq,
    input  logic                          i_rgnt,
    input  pip_vrf_rrsp_t                 i_rrsp
);

  localparam int unsigned IXQ_DEPTH = VRF_RD_LAT + 2;
  localparam int unsigned CR_W = $clog2(IXQ_DEPTH + 1);
  localparam int unsigned OWN_W = $clog2(NXW);
  localparam int unsigned EGS_LG = $clog2(EGS_PER_REG);

  if (VRF_RD_LAT < 1) begin : gen_lat_chk
    $error("pip_lsu_ixr: VRF_RD_LAT must be at least 1");
  end
  if ((NXW != 3) || (XW_CHK != 0) || (XW_LD != 1) || (XW_ST != 2)) begin : gen_nxw_chk
    $error("pip_lsu_ixr: three element walkers expected (XW_CHK 0, XW_LD 1, XW_ST 2)");
  end

  // Word of the index group (register r) that holds the index of element e
  function automatic pip_word_t word_of(logic [4:0] r, pip_vl_t e, logic [1:0] ei);
    logic [IMG_W-1:0] b;
    b = IMG_W'(e) << ei;
    return (pip_word_t'(r) << EGS_LG) + pip_word_t'(b >> LG_DB);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stream state
  // ---------------------------------------------------------------------------------------
  logic [NXW-1:0] run_r;
  logic [NXW-1:0] kst_r;  // entry killed in the start cycle
  liq_idx_t idx_r[NXW];
  logic [1:0] eew_r[NXW];
  pip_word_t w_r[NXW];  // next word
  pip_word_t wl_r[NXW];  // last word
  logic [NXW-1:0] rq_left_r;  // words left to request
  pip_vl_t c_r[NXW];  // next element
  pip_vl_t fin_r[NXW];
  logic [NXW-1:0] x_left_r;  // elements left to extract
  logic [CR_W-1:0] cred_r[NXW];
  // Output ring of two slots per stream: valid, last element, index; read and write slot
  logic [1:0] ov_r[NXW];
  logic [1:0] ol_r[NXW];
  logic [XLEN-1:0] os_r[NXW][2];
  logic [NXW-1:0] rp_r;
  logic [NXW-1:0] wp_r;
  logic vfy_r;  // check stream: query only
  logic ans_r;  // query of last cycle, same word

  logic [NXW-1:0] idle;
  logic [NXW-1:0] start;
  logic [NXW-1:0] killed;
  logic [NXW-1:0] stop;
  logic [NXW-1:0] ends;  // the walk's reading ends
  logic [NXW-1:0] take;
  logic [NXW-1:0] cand;
  logic [NXW-1:0] rq_load;
  logic [NXW-1:0] rd_on;  // reading (data kept)
  logic [NXW-1:0] ext_fire;
  logic [NXW-1:0] pop_eg;
  logic [NXW-1:0] x_last;
  logic [NXW-1:0] eg_end;
  logic [NXW-1:0] q_valid;
  logic [NXW-1:0] q_push;
  logic [XLEN-1:0] ix_val[NXW];
  pip_eg_t q_head[NXW];
  logic [NXW-1:0] held;  // the port request is the stream's
  logic [NXW-1:0] inflight;  // a read of the stream in flight
  logic hz_ok;
  logic vadv;  // check stream: word verified
  logic port_free;

  // Port request and reads in flight
  logic rq_valid_r;
  logic [OWN_W-1:0] rq_own_r;
  pip_word_t rq_word_r;
  pip_sbid_t rq_sb_r;
  logic [VRF_RD_LAT-1:0] vld_sr;  // reads in flight, by age
  logic [VRF_RD_LAT-1:0] keep_sr;  // their data is kept
  logic [VRF_RD_LAT-1:0][OWN_W-1:0] own_sr;  // their stream
  logic gnt;

  assign gnt       = rq_valid_r && i_rgnt;
  assign port_free = !rq_valid_r || i_rgnt;

  // The check stream's word of the last query is ready when it did not move since and the
  // scheduler reports no pending writer.
  assign hz_ok     = ans_r && !i_ixq_wait;
  assign vadv      = run_r[XW_CHK] && vfy_r && rq_left_r[XW_CHK] && hz_ok;

  always_comb begin
    for (int unsigned s = 0; s < NXW; s++) begin
      held[s]     = rq_valid_r && (rq_own_r == OWN_W'(s));
      inflight[s] = 1'b0;
      for (int unsigned k = 0; k < VRF_RD_LAT; k++) begin
        if (vld_sr[k] && (own_sr[k] == OWN_W'(s))) inflight[s] = 1'b1;
      end
      idle[s] = !run_r[s] && !held[s] && !inflight[s];
      start[s] = i_req[s].start && idle[s];
      killed[s] = run_r[s] && (i_kill_vec[idx_r[s]] || kst_r[s]);
      stop[s] = run_r[s] && i_req[s].stop;
      ends[s] = killed[s] || stop[s];
      take[s] = ov_r[s][rp_r[s]] && i_req[s].take;
      rd_on[s] = run_r[s] && !((s == XW_CHK) && vfy_r);
      // A request may be loaded in the cycle its walk ends: it is granted and its data dropped.
      cand[s]   = rd_on[s] && rq_left_r[s] && (cred_r[s] < CR_W'(IXQ_DEPTH)) &&
                  ((s != XW_CHK) || hz_ok);
    end
  end

  // Fixed priority: store stream, load stream, check stream
  assign rq_load[XW_ST]  = port_free && cand[XW_ST];
  assign rq_load[XW_LD]  = port_free && cand[XW_LD] && !cand[XW_ST];
  assign rq_load[XW_CHK] = port_free && cand[XW_CHK] && !cand[XW_ST] && !cand[XW_LD];

  for (genvar s = 0; s < NXW; s++) begin : gen_stream
    // The check stream goes on verifying after a stop (trap element) while words are left.
    logic to_vfy;
    logic fin;
    if (s == XW_CHK) begin : gen_chk_end
      assign to_vfy = stop[s] && !killed[s] && rq_left_r[s] && !vfy_r;
      assign fin    = killed[s] || (stop[s] && !to_vfy && !vfy_r) ||
                      (vadv && (w_r[s] == wl_r[s])) || (vfy_r && !rq_left_r[s]);
    end else begin : gen_acc_end
      assign to_vfy = 1'b0;
      assign fin    = ends[s];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        run_r[s] <= 1'b0;
        kst_r[s] <= 1'b0;
      end else begin
        kst_r[s] <= start[s] && i_kill_vec[i_req[s].walk.idx];
        if (start[s]) run_r[s] <= 1'b1;
        else if (fin || (take[s] && ol_r[s][rp_r[s]])) run_r[s] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (start[s]) begin
        idx_r[s] <= i_req[s].walk.idx;
        eew_r[s] <= i_req[s].walk.ix_eew;
        w_r[s]   <= word_of(i_req[s].walk.ix_reg, i_req[s].walk.first, i_req[s].walk.ix_eew);
        wl_r[s]  <= word_of(i_req[s].walk.ix_reg, i_req[s].walk.fin - 1'b1, i_req[s].walk.ix_eew);
        c_r[s]   <= i_req[s].walk.first;
        fin_r[s] <= i_req[s].walk.fin;
      end else begin
        if (rq_load[s] || ((s == XW_CHK) && vadv)) w_r[s] <= w_r[s] + 1'b1;
        if (ext_fire[s]) c_r[s] <= c_r[s] + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rq_left_r[s] <= 1'b0;
      end else if (start[s]) begin
        rq_left_r[s] <= 1'b1;
      end else if ((ends[s] && !to_vfy) ||
                   ((rq_load[s] || ((s == XW_CHK) && vadv)) && (w_r[s] == wl_r[s]))) begin
        rq_left_r[s] <= 1'b0;
      end
    end

    // A slot is taken by a request and returned by the pop of its EG; an ended walk returns
    // all (its queue is cleared and no further request is kept).
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cred_r[s] <= '0;
      end else if (ends[s] || start[s]) begin
        cred_r[s] <= '0;
      end else begin
        cred_r[s] <= cred_r[s] + CR_W'(rq_load[s]) - CR_W'(pop_eg[s]);
      end
    end

    // Index queue
    assign q_push[s] = i_rrsp.valid && keep_sr[VRF_RD_LAT-1] && (own_sr[VRF_RD_LAT-1] == OWN_W'(s));

    logic [$clog2(IXQ_DEPTH+1)-1:0] unused_q_cnt;
    logic                           unused_q_full;
    logic                           unused_q_empty;
    logic                           unused_q_ready;

    pip_fifo #(
        .DEPTH     (IXQ_DEPTH),
        .T         (pip_eg_t),
        .CHECK_PUSH(1'b1),
        .CHECK_POP (1'b1)
    ) u_q (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (ends[s]),
        .i_push_valid(q_push[s]),
        .o_push_ready(unused_q_ready),
        .i_push_data (i_rrsp.data),
        .o_pop_valid (q_valid[s]),
        .i_pop_ready (pop_eg[s]),
        .o_pop_data  (q_head[s]),
        .o_count     (unused_q_cnt),
        .o_full      (unused_q_full),
        .o_empty     (unused_q_empty)
    );

    // Extraction of element c from the head EG: byte k of the index is byte (b0 + k) mod DB of
    // the EG; bytes past the index width are masked, so the wrap-around never matters.
    always_comb begin
      logic [     LG_DB-1:0]      b0;
      logic [     LG_DB-1:0]      b1;
      logic [DLEN_BYTES-1:0][7:0] hb;
      logic [           7:0][7:0] sh;
      b0 = LG_DB'(c_r[s]) << eew_r[s];
      b1 = LG_DB'(c_r[s] + 1'b1) << eew_r[s];
      hb = q_head[s];
      for (int unsigned k = 0; k < 8; k++) sh[k] = hb[LG_DB'(b0+LG_DB'(k))];
      case (eew_r[s])
        2'd0:    ix_val[s] = XLEN'(sh[0]);
        2'd1:    ix_val[s] = XLEN'(sh[1:0]);
        2'd2:    ix_val[s] = XLEN'(sh[3:0]);
        default: ix_val[s] = sh;
      endcase
      eg_end[s] = b1 == '0;
    end

    // An element is extracted when a ring slot is free at the start of the cycle: the take of
    // the cycle (the owner's late decision) does not reach the extraction, the pop of the head
    // EG or the credits. Two slots keep one element per cycle: a slot taken in cycle t is
    // refilled in t+1 while the other is shown.
    assign x_last[s]   = (c_r[s] + 1'b1) == fin_r[s];
    assign ext_fire[s] = run_r[s] && x_left_r[s] && q_valid[s] && !(&ov_r[s]);
    assign pop_eg[s]   = ext_fire[s] && (eg_end[s] || x_last[s]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        x_left_r[s] <= 1'b0;
      end else if (start[s]) begin
        x_left_r[s] <= 1'b1;
      end else if (ends[s] || (ext_fire[s] && x_last[s])) begin
        x_left_r[s] <= 1'b0;
      end
    end

    // Ring: the extraction writes slot wp_r, the take empties slot rp_r. An extraction finds
    // a free slot, and a take a full one, so in a cycle with both they are different slots.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ov_r[s] <= '0;
        rp_r[s] <= 1'b0;
        wp_r[s] <= 1'b0;
      end else if (ends[s]) begin
        ov_r[s] <= '0;
        rp_r[s] <= 1'b0;
        wp_r[s] <= 1'b0;
      end else begin
        if (ext_fire[s]) begin
          ov_r[s][wp_r[s]] <= 1'b1;
          wp_r[s]          <= !wp_r[s];
        end
        if (take[s]) begin
          ov_r[s][rp_r[s]] <= 1'b0;
          rp_r[s]          <= !rp_r[s];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (ext_fire[s]) begin
        os_r[s][wp_r[s]] <= ix_val[s];
        ol_r[s][wp_r[s]] <= x_last[s];
      end
    end

    assign o_rsp[s].ready = idle[s];
    assign o_rsp[s].valid = ov_r[s][rp_r[s]];
    assign o_rsp[s].index = os_r[s][rp_r[s]];
  end

  // ---------------------------------------------------------------------------------------
  // Check stream: readiness query and verification after a stop
  // ---------------------------------------------------------------------------------------
  assign o_ixq_valid = run_r[XW_CHK] && rq_left_r[XW_CHK];
  assign o_ixq_word  = w_r[XW_CHK];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vfy_r <= 1'b0;
      ans_r <= 1'b0;
    end else begin
      if (start[XW_CHK] || killed[XW_CHK] || !run_r[XW_CHK]) vfy_r <= 1'b0;
      else if (stop[XW_CHK] && rq_left_r[XW_CHK]) vfy_r <= 1'b1;
      // The answer of the next cycle is for the word of this cycle, unless it moves now.
      ans_r <= o_ixq_valid && !start[XW_CHK] && !rq_load[XW_CHK] && !vadv;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Port request and reads in flight (data exactly VRF_RD_LAT cycles after the grant)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
    end else if (|rq_load) begin
      rq_valid_r <= 1'b1;
    end else if (i_rgnt) begin
      rq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < NXW; s++) begin
      if (rq_load[s]) begin
        rq_own_r  <= OWN_W'(s);
        rq_word_r <= w_r[s];
        rq_sb_r   <= i_sb_head;
      end
    end
  end

  assign o_rreq.valid = rq_valid_r;
  assign o_rreq.sb_id = rq_sb_r;
  assign o_rreq.role  = ROLE_VS2;
  assign o_rreq.word  = rq_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_sr  <= '0;
      keep_sr <= '0;
    end else begin
      for (int unsigned k = 0; k < VRF_RD_LAT; k++) begin
        if (k == 0) begin
          vld_sr[k]  <= gnt;
          keep_sr[k] <= gnt && rd_on[rq_own_r] && !ends[rq_own_r];
        end else begin
          vld_sr[k]  <= vld_sr[k-1];
          keep_sr[k] <= keep_sr[k-1] && rd_on[own_sr[k-1]] && !ends[own_sr[k-1]];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < VRF_RD_LAT; k++) begin
      own_sr[k] <= (k == 0) ? rq_own_r : own_sr[k-1];
    end
  end

  assign o_busy = !(&idle);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar w = 0; w < NXW; w++) begin : gen_walker_chk
    a_start_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[w].start |-> idle[w])
    else $error("pip_lsu_ixr: walk started while its stream is not ready");

    a_start_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[w].start |-> (i_req[w].walk.first < i_req[w].walk.fin))
    else $error("pip_lsu_ixr: empty index walk");

    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[w].take |-> o_rsp[w].valid)
    else $error("pip_lsu_ixr: index taken while none is shown");

    a_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cred_r[w] <= CR_W'(IXQ_DEPTH))
    else $error("pip_lsu_ixr: index queue credits overflow");

    a_credit_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_eg[w] |-> (cred_r[w] != '0))
    else $error("pip_lsu_ixr: index queue credits underflow");

    // Output ring: element number of each slot and the next element the owner must take.
    pip_vl_t a_el_r [2];
    pip_vl_t a_nx_r;

    always_ff @(posedge i_clk) begin
      if (ext_fire[w]) a_el_r[wp_r[w]] <= c_r[w];
      if (start[w]) a_nx_r <= i_req[w].walk.first;
      else if (take[w]) a_nx_r <= a_nx_r + 1'b1;
    end

    a_ring_ptrs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ov_r[w][0] ^ ov_r[w][1]) ? (ov_r[w][rp_r[w]] && (rp_r[w] != wp_r[w])) :
                                  (rp_r[w] == wp_r[w]))
    else $error("pip_lsu_ixr: output ring pointers disagree with its valid slots");

    a_ring_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ext_fire[w] |-> !ov_r[w][wp_r[w]])
    else $error("pip_lsu_ixr: index extracted into a full output slot");

    a_ring_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_r[w] |-> (ov_r[w] == '0))
    else $error("pip_lsu_ixr: index shown by a stream without a walk");

    a_take_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[w] |-> (a_el_r[rp_r[w]] == a_nx_r))
    else $error("pip_lsu_ixr: index taken out of element order, lost or repeated");

    a_ring_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(ov_r[w]))
    else $error("pip_lsu_ixr: output ring state unknown");
  end

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rq_load))
  else $error("pip_lsu_ixr: two streams loaded the port request in one cycle");

  a_chk_ready_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_load[XW_CHK] |-> hz_ok)
  else $error("pip_lsu_ixr: check stream read an index word not reported written");

  a_rsp_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rrsp.valid == vld_sr[VRF_RD_LAT-1])
  else $error("pip_lsu_ixr: index data without a read in flight, or a read without data");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rq_valid_r && !i_rgnt) |=> (rq_valid_r && $stable(
      {rq_word_r, rq_sb_r}
  )))
  else $error("pip_lsu_ixr: index read request withdrawn or changed before its grant");

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {run_r, rq_valid_r, rq_left_r, x_left_r, rp_r, wp_r, vld_sr, keep_sr, vfy_r, ans_r}
  ))
  else $error("pip_lsu_ixr: control state unknown");
`endif

endmodule
