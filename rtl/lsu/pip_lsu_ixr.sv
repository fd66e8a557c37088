// pip_lsu_ixr: index reader of indexed accesses. Reads the index EGs of one walk at a time on
// the VRF read port RQ_LSU_IX (o_rreq: role ROLE_VS2, sb_id = i_sb_head, held until i_rgnt)
// and gives the walk's element indices, zero-extended, in element order to the address
// generator of the walker that started it (its owner, XW_*).
// Start: i_req[w].start with i_req[w].walk while o_rsp[w].ready (reader idle; one walker at a
//   time). The index EGs of [first, fin) are requested in increasing order, one per cycle,
//   while one of IXQ_DEPTH = VRF_RD_LAT + 2 credits is free (request register, reads in flight
//   and queued EGs); data arrive on i_rrsp VRF_RD_LAT cycles after the grant into the queue.
// Extraction: one element per cycle from the queue head (a DB-byte shift by (c << ei) mod DB
//   and a mask by ei) into the output register (o_rsp[owner].valid, .index), taken by
//   i_req[owner].take; the head EG is popped with its last element. The reader is idle once the
//   last index is taken.
// Stop (i_req[owner].stop) or a kill of the walked entry: queue and output cleared at the end of
//   the cycle, no further request; a held request stays until granted and the data of every
//   read in flight is dropped; o_busy until then.
// Index reads need no hazard check: they follow the retirement of every older instruction
//   (LSU specification, "Index reader"), and name no scoreboard entry.
module pip_lsu_ixr
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Walks and indices, one requester per element walker (XW_*)
    input  lsu_ixreq_t                    i_req     [NXW],
    output lsu_ixrsp_t                    o_rsp     [NXW],
    input  logic          [LIQ_DEPTH-1:0] i_kill_vec,
    output logic                          o_busy,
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
  if (NXW != 3) begin : gen_nxw_chk
    $error("pip_lsu_ixr: three element walkers expected (XW_CHK, XW_LD, XW_ST)");
  end

  // EG of the index group that holds the index of element e
  function automatic logic [EG_W-1:0] eg_of(pip_vl_t e, logic [1:0] ei);
    logic [IMG_W-1:0] b;
    b = IMG_W'(e) << ei;
    return EG_W'(b >> LG_DB);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------------------
  logic                                run_r;
  logic      [              OWN_W-1:0] own_r;
  liq_idx_t                            idx_r;
  logic      [                    4:0] reg_r;
  logic      [                    1:0] eew_r;
  logic      [               EG_W-1:0] g_r;  // next index EG to request
  logic      [               EG_W-1:0] g1_r;  // last index EG of the walk
  logic                                rq_left_r;  // index EGs left to request
  pip_vl_t                             c_r;  // next element to extract
  pip_vl_t                             fin_r;
  logic                                x_left_r;  // elements left to extract
  logic                                rq_valid_r;
  pip_word_t                           rq_word_r;
  logic      [               CR_W-1:0] cred_r;
  logic      [         VRF_RD_LAT-1:0] vld_sr;  // reads in flight, by age
  logic      [         VRF_RD_LAT-1:0] keep_sr;  // their data is kept (walk not ended)
  logic                                out_valid_r;
  logic                                out_last_r;
  logic      [               XLEN-1:0] out_r;

  logic                                idle;
  logic      [                NXW-1:0] st_vec;
  logic                                start;
  lsu_ixw_t                            sw;
  logic      [              OWN_W-1:0] sw_own;
  logic                                killed;
  logic                                abort;
  logic                                take;
  logic                                gnt;
  logic                                rq_load;
  logic                                ext_fire;
  logic                                pop_eg;
  logic                                x_last;
  logic                                eg_end;
  logic      [               XLEN-1:0] ix_val;

  logic                                q_valid;
  pip_eg_t                             q_head;
  logic                                q_push;
  logic      [$clog2(IXQ_DEPTH+1)-1:0] unused_q_cnt;
  logic                                unused_q_full;
  logic                                unused_q_empty;
  logic                                unused_q_ready;

  assign idle   = !run_r && !rq_valid_r && (vld_sr == '0);
  assign killed = run_r && i_kill_vec[idx_r];
  assign abort  = run_r && (i_req[own_r].stop || killed);
  assign take   = out_valid_r && i_req[own_r].take;
  assign gnt    = rq_valid_r && i_rgnt;

  // Start: one walk at a time. Only one instruction reads indices at any time (each waits for
  // the retirement of every older one), so two walkers never start in the same cycle (asserted).
  always_comb begin
    sw     = i_req[XW_CHK].walk;
    sw_own = OWN_W'(XW_CHK);
    for (int unsigned w = 0; w < NXW; w++) begin
      st_vec[w] = i_req[w].start && idle;
      if (st_vec[w]) begin
        sw     = i_req[w].walk;
        sw_own = OWN_W'(w);
      end
    end
  end
  assign start = |st_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (start) begin
      run_r <= 1'b1;
    end else if (abort || (take && out_last_r)) begin
      run_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      own_r <= sw_own;
      idx_r <= sw.idx;
      reg_r <= sw.ix_reg;
      eew_r <= sw.ix_eew;
      g_r   <= eg_of(sw.first, sw.ix_eew);
      g1_r  <= eg_of(sw.fin - 1'b1, sw.ix_eew);
      c_r   <= sw.first;
      fin_r <= sw.fin;
    end else begin
      if (rq_load) g_r <= g_r + 1'b1;
      if (ext_fire) c_r <= c_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Requests and credits
  // ---------------------------------------------------------------------------------------
  assign rq_load = run_r && !abort && rq_left_r && (!rq_valid_r || i_rgnt) &&
                   (cred_r < CR_W'(IXQ_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
      rq_left_r  <= 1'b0;
    end else begin
      if (rq_load) rq_valid_r <= 1'b1;
      else if (i_rgnt) rq_valid_r <= 1'b0;
      if (start) rq_left_r <= 1'b1;
      else if (abort || (rq_load && (g_r == g1_r))) rq_left_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_load) rq_word_r <= (pip_word_t'(reg_r) << EGS_LG) + pip_word_t'(g_r);
  end

  // A slot is taken by a request and returned by the pop of its EG; a stopped walk returns all
  // (its queue is cleared and no further request is loaded before the reader is idle).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cred_r <= '0;
    end else if (abort) begin
      cred_r <= '0;
    end else begin
      cred_r <= cred_r + CR_W'(rq_load) - CR_W'(pop_eg);
    end
  end

  assign o_rreq.valid = rq_valid_r;
  assign o_rreq.sb_id = i_sb_head;
  assign o_rreq.role  = ROLE_VS2;
  assign o_rreq.word  = rq_word_r;

  // Reads in flight: data arrive exactly VRF_RD_LAT cycles after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_sr  <= '0;
      keep_sr <= '0;
    end else begin
      for (int unsigned k = 0; k < VRF_RD_LAT; k++) begin
        vld_sr[k]  <= (k == 0) ? gnt : vld_sr[k-1];
        keep_sr[k] <= ((k == 0) ? gnt : keep_sr[k-1]) && run_r && !abort;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Index queue
  // ---------------------------------------------------------------------------------------
  assign q_push = i_rrsp.valid && keep_sr[VRF_RD_LAT-1];

  pip_fifo #(
      .DEPTH     (IXQ_DEPTH),
      .T         (pip_eg_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (abort),
      .i_push_valid(q_push),
      .o_push_ready(unused_q_ready),
      .i_push_data (i_rrsp.data),
      .o_pop_valid (q_valid),
      .i_pop_ready (pop_eg),
      .o_pop_data  (q_head),
      .o_count     (unused_q_cnt),
      .o_full      (unused_q_full),
      .o_empty     (unused_q_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Extraction: element c_r from the head EG
  // ---------------------------------------------------------------------------------------
  // Byte k of the index is byte (b0 + k) mod DB of the head EG; bytes past the index width are
  // masked, so the wrap-around never matters.
  always_comb begin
    logic [     LG_DB-1:0]      b0;
    logic [     LG_DB-1:0]      b1;
    logic [DLEN_BYTES-1:0][7:0] hb;
    logic [           7:0][7:0] sh;
    b0 = LG_DB'(c_r) << eew_r;
    b1 = LG_DB'(c_r + 1'b1) << eew_r;
    hb = q_head;
    for (int unsigned k = 0; k < 8; k++) sh[k] = hb[LG_DB'(b0+LG_DB'(k))];
    case (eew_r)
      2'd0:    ix_val = XLEN'(sh[0]);
      2'd1:    ix_val = XLEN'(sh[1:0]);
      2'd2:    ix_val = XLEN'(sh[3:0]);
      default: ix_val = sh;
    endcase
    eg_end = b1 == '0;
  end

  assign x_last   = (c_r + 1'b1) == fin_r;
  assign ext_fire = run_r && !abort && x_left_r && q_valid && (!out_valid_r || take);
  assign pop_eg   = ext_fire && (eg_end || x_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_left_r    <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (start) x_left_r <= 1'b1;
      else if (abort || (ext_fire && x_last)) x_left_r <= 1'b0;
      if (abort) out_valid_r <= 1'b0;
      else if (ext_fire) out_valid_r <= 1'b1;
      else if (take) out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ext_fire) begin
      out_r      <= ix_val;
      out_last_r <= x_last;
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NXW; w++) begin
      o_rsp[w].ready = idle;
      o_rsp[w].valid = out_valid_r && (own_r == OWN_W'(w));
      o_rsp[w].index = out_r;
    end
  end
  assign o_busy = !idle;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar w = 0; w < NXW; w++) begin : gen_walker_chk
    a_start_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[w].start |-> idle)
    else $error("pip_lsu_ixr: walk started while the reader is not ready");

    a_start_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[w].start |-> (i_req[w].walk.first < i_req[w].walk.fin))
    else $error("pip_lsu_ixr: empty index walk");

    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[w].take |-> o_rsp[w].valid)
    else $error("pip_lsu_ixr: index taken while none is shown");
  end

  a_start_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(st_vec))
  else $error("pip_lsu_ixr: two walks started in one cycle");

  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cred_r <= CR_W'(IXQ_DEPTH))
  else $error("pip_lsu_ixr: index queue credits overflow");

  a_credit_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_eg |-> (cred_r != '0))
  else $error("pip_lsu_ixr: index queue credits underflow");

  a_rsp_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rrsp.valid == vld_sr[VRF_RD_LAT-1])
  else $error("pip_lsu_ixr: index data without a read in flight, or a read without data");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rq_valid_r && !i_rgnt) |=> (rq_valid_r && $stable(
      rq_word_r
  )))
  else $error("pip_lsu_ixr: index read request withdrawn or changed before its grant");

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {run_r, rq_valid_r, rq_left_r, x_left_r, out_valid_r, vld_sr, keep_sr, cred_r}
  ))
  else $error("pip_lsu_ixr: control state unknown");
`endif

endmodule
