// pip_lsu_ld: load EG stepper and merge. Takes issued loads in order (i_push, a 4-entry queue).
// Stepper (one EG per cycle): S1 forms the op of EG j (word vd*EGS_PER_REG + j, body and tail
//   byte masks, lane_we, needs_old) for j = j0 .. j0 + n_eg - 1 of the fetched span; EGs past
//   the EG of element vl-1 are drain-only; a load without EGs gets one completion op. S2 holds
//   the op (registered o_hz_req for a write) and pushes it into a 4-entry op queue when the
//   scoreboard allows the write and, for needs_old, the old-destination read register
//   (o_rreq, held until i_rgnt; data 2 cycles later into a 4-entry queue, slots reserved) is
//   free.
// Merge: fires when the op, its aligned EG, its old destination and, for a token, a result
//   credit (i_credit_ok) are available; the v0 bits are read here, after the hazard check, so
//   they are final. The last op of a load also waits while a bus-error check of that load is in
//   progress (i_chk_*): its errored slots were offered to the check before its last EG was
//   aligned, so the event precedes the last token, and the load stays in the scoreboard with v0
//   final until the check ends. o_tok is combinational and registered by the top; the last op
//   of a load reports done (o_done_*).
module pip_lsu_ld
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Issued loads
    input  logic                     i_push,
    input  liq_idx_t                 i_push_idx,
    /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
    input  pip_iss_t                 i_push_iss,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_full,
    // LIQ state
    input  lsu_snap_t                i_snap      [LIQ_DEPTH],
    input  lsu_span_t                i_span      [LIQ_DEPTH],
    // Hazard check of the EG write
    output pip_hz_req_t              o_hz_req,
    input  logic                     i_hz_ok,
    // Old-destination read
    output pip_vrf_rreq_t            o_rreq,
    input  logic                     i_rgnt,
    input  pip_vrf_rrsp_t            i_rrsp,
    input  logic          [VLEN-1:0] i_v0,
    // Aligned EGs
    input  logic                     i_eg_valid,
    output logic                     o_eg_pop,
    input  pip_eg_t                  i_eg_data,
    // Bus-error check of the load of LIQ entry i_chk_idx in progress (pip_lsu_lerr)
    input  logic                     i_chk_valid,
    input  liq_idx_t                 i_chk_idx,
    // Result token
    input  logic                     i_credit_ok,
    output pip_res_t                 o_tok,
    // LIQ: load finished
    output logic                     o_done_valid,
    output liq_idx_t                 o_done_idx
);

  localparam int unsigned QD = 4;
  localparam int unsigned OPD = 4;
  // Old-destination slots: reserved at the request, freed at the merge; the loop takes
  // VRF_RD_LAT + 3 cycles (see SDD in pip_lsu_st), so that many slots keep one EG per cycle.
  localparam int unsigned OLDD = VRF_RD_LAT + 3;
  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned LG_EGS = $clog2(EGS_PER_REG);
  localparam int unsigned J_W = EG_W - 1;  // EG index inside a group of 8 registers
  localparam int unsigned OC_W = $clog2(OLDD + 1);

  typedef enum logic [1:0] {
    OP_WRITE,
    OP_DRAIN,
    OP_NONE
  } op_kind_e;

  typedef struct packed {
    liq_idx_t   idx;
    pip_sbid_t  sb_id;
    pip_vl_t    vl;
    pip_vl_t    vstart;
    logic       vm;
    logic       vma;
    logic       vta;
    logic       partial;
    logic [4:0] vd;
    logic [1:0] lg_fg;    // log2 registers of a field group (segment loads)
  } stq_t;

  typedef struct packed {
    op_kind_e          kind;
    logic              last;
    logic              needs_old;
    liq_idx_t          idx;
    pip_sbid_t         sb_id;
    pip_word_t         word;
    logic [NLANES-1:0] lane_we;
    logic [DB-1:0]     body;
    logic [DB-1:0]     tail;
    logic [J_W-1:0]    j;
    logic [1:0]        eew;
    logic              vm;
    logic              vma;
    logic              tail_one;
  } op_t;

  // ---------------------------------------------------------------------------------------
  // Load queue
  // ---------------------------------------------------------------------------------------
  stq_t                    q_in;
  stq_t                    q_head;
  logic                    q_valid;
  logic                    q_pop;
  logic [$clog2(QD+1)-1:0] unused_q_cnt;
  logic                    unused_q_empty;
  logic                    unused_q_ready;

  always_comb begin
    q_in.idx     = i_push_idx;
    q_in.sb_id   = i_push_iss.sb_id;
    q_in.vl      = i_push_iss.vl;
    q_in.vstart  = i_push_iss.vstart;
    q_in.vm      = i_push_iss.dec.vm;
    q_in.vma     = i_push_iss.vma;
    q_in.vta     = i_push_iss.vta;
    q_in.partial = i_push_iss.partial;
    q_in.vd      = i_push_iss.dec.vd;
    q_in.lg_fg   = (i_push_iss.dec.emul_vd > 4'sd0) ? i_push_iss.dec.emul_vd[1:0] : 2'd0;
  end

  pip_fifo #(
      .DEPTH     (QD),
      .T         (stq_t),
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

  // ---------------------------------------------------------------------------------------
  // Stepper S1: instruction registers and op formation
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t             h_sn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [IMG_W-1:0] h_vsb;
  logic      [IMG_W-1:0] h_vlb;

  assign h_sn  = i_snap[q_head.idx];
  assign h_vsb = IMG_W'(q_head.vstart) << h_sn.eew;
  assign h_vlb = IMG_W'(q_head.vl) << h_sn.eew;

  logic                  act_r;
  logic                  none_r;
  liq_idx_t              idx_r;
  pip_sbid_t             sb_r;
  pip_word_t             vdw_r;
  logic      [  J_W-1:0] j_r;
  logic      [  J_W-1:0] jlast_r;
  logic      [  J_W-1:0] jb1_r;
  logic                  body_any_r;
  logic      [IMG_W-1:0] vsb_r;
  logic      [IMG_W-1:0] vlb_r;
  logic      [      1:0] eew_r;
  logic                  vm_r;
  logic                  vma_r;
  logic                  tail_one_r;
  // Segment loads: field f of EG j writes word vd * EGS + f * G + j (G words per field group);
  // the fields of one EG are stepped together, f = 0 .. nf.
  logic      [      2:0] nf_r;
  logic      [      2:0] f_r;
  pip_word_t             g_r;
  pip_word_t             fofs_r;

  op_t                   op;
  logic                  s1_last;
  logic                  s1_adv;
  logic                  load;

  always_comb begin
    logic [IMG_W-1:0] b;
    logic             written;
    logic [   DB-1:0] oldb;
    op.idx      = idx_r;
    op.sb_id    = sb_r;
    op.word     = vdw_r + fofs_r + pip_word_t'(j_r);
    op.j        = j_r;
    op.eew      = eew_r;
    op.vm       = vm_r;
    op.vma      = vma_r;
    op.tail_one = tail_one_r;
    written     = body_any_r && (j_r <= jb1_r);
    for (int unsigned x = 0; x < DB; x++) begin
      b = IMG_W'({j_r, LG_DB'(x)});
      op.body[x] = (b >= vsb_r) && (b < vlb_r);
      op.tail[x] = b >= vlb_r;
      oldb[x]    = (!op.body[x] && !op.tail[x]) || (op.tail[x] && !tail_one_r) ||
                   (op.body[x] && !vm_r && !vma_r);
    end
    op.needs_old = 1'b0;
    for (int unsigned l = 0; l < NLANES; l++) begin
      op.lane_we[l] = written && (|(op.body[8*l+:8] | (op.tail[8*l+:8] &{8{tail_one_r}})));
      if (op.lane_we[l] && (|oldb[8*l+:8])) op.needs_old = 1'b1;
    end
    s1_last = none_r || ((j_r == jlast_r) && (f_r == nf_r));
    op.last = s1_last;
    if (none_r) op.kind = OP_NONE;
    else if (written) op.kind = OP_WRITE;
    else op.kind = OP_DRAIN;
    if (op.kind != OP_WRITE) op.needs_old = 1'b0;
  end

  // S2 register
  logic cand_valid_r;
  op_t  cand_r;
  logic s2_fire;

  assign s1_adv = act_r && (!cand_valid_r || s2_fire);
  assign load   = q_valid && (!act_r || (s1_adv && s1_last));
  assign q_pop  = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
    end else if (load) begin
      act_r <= 1'b1;
    end else if (s1_adv && s1_last) begin
      act_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
      lsu_span_t           sp;
      /* verilator lint_on UNUSEDSIGNAL */
      logic      [J_W-1:0] j0;
      sp = i_span[q_head.idx];
      j0 = J_W'(h_vsb >> LG_DB);
      none_r <= sp.n_eg == '0;
      idx_r  <= q_head.idx;
      sb_r   <= q_head.sb_id;
      vdw_r  <= pip_word_t'(q_head.vd) << LG_EGS;
      j_r    <= j0;
      // A segment load's fetched span counts image EGs; its EGs per field are those of
      // [vstart, evl).
      if (h_sn.nf != 3'd0) begin
        jlast_r <= J_W'(((IMG_W'(h_sn.evl) << h_sn.eew) - 1'b1) >> LG_DB);
      end else begin
        jlast_r <= j0 + J_W'(sp.n_eg) - 1'b1;
      end
      nf_r       <= h_sn.nf;
      f_r        <= '0;
      g_r        <= pip_word_t'(EGS_PER_REG) << q_head.lg_fg;
      fofs_r     <= '0;
      jb1_r      <= J_W'((h_vlb - 1'b1) >> LG_DB);
      body_any_r <= q_head.vstart < q_head.vl;
      vsb_r      <= h_vsb;
      vlb_r      <= h_vlb;
      eew_r      <= h_sn.eew;
      vm_r       <= q_head.vm;
      vma_r      <= q_head.vma;
      // Mask loads are tail-agnostic, except a partial one: nothing at or past the trap
      // element changes.
      tail_one_r <= q_head.vta || (h_sn.mask_acc && !q_head.partial);
    end else if (s1_adv) begin
      if (f_r == nf_r) begin
        j_r    <= j_r + 1'b1;
        f_r    <= '0;
        fofs_r <= '0;
      end else begin
        f_r    <= f_r + 1'b1;
        fofs_r <= fofs_r + g_r;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stepper S2: hazard check, op queue, old-destination read
  // ---------------------------------------------------------------------------------------
  logic                 opq_full;
  logic                 rq_valid_r;
  pip_sbid_t            rq_sb_r;
  pip_word_t            rq_word_r;
  logic      [OC_W-1:0] old_rsv_r;
  logic                 old_pop;
  logic                 old_ok;

  assign old_ok = (!rq_valid_r || i_rgnt) && (old_rsv_r < OC_W'(OLDD));
  assign s2_fire = cand_valid_r && ((cand_r.kind != OP_WRITE) || i_hz_ok) && !opq_full &&
                   (!cand_r.needs_old || old_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (s1_adv) begin
      cand_valid_r <= 1'b1;
    end else if (s2_fire) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_adv) cand_r <= op;
  end

  always_comb begin
    o_hz_req          = '0;
    o_hz_req.valid    = cand_valid_r && (cand_r.kind == OP_WRITE);
    o_hz_req.sb_id    = cand_r.sb_id;
    o_hz_req.wr_valid = cand_valid_r && (cand_r.kind == OP_WRITE);
    o_hz_req.wr_word  = cand_r.word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
      old_rsv_r  <= '0;
    end else begin
      if (s2_fire && cand_r.needs_old) rq_valid_r <= 1'b1;
      else if (i_rgnt) rq_valid_r <= 1'b0;
      old_rsv_r <= old_rsv_r + OC_W'(s2_fire && cand_r.needs_old) - OC_W'(old_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_fire && cand_r.needs_old) begin
      rq_sb_r   <= cand_r.sb_id;
      rq_word_r <= cand_r.word;
    end
  end

  always_comb begin
    o_rreq.valid = rq_valid_r;
    o_rreq.sb_id = rq_sb_r;
    o_rreq.role  = ROLE_VS3;
    o_rreq.word  = rq_word_r;
  end

  op_t                      opq_head;
  logic                     opq_valid;
  logic                     opq_pop;
  logic [$clog2(OPD+1)-1:0] unused_opq_cnt;
  logic                     unused_opq_empty;
  logic                     unused_opq_ready;

  pip_fifo #(
      .DEPTH     (OPD),
      .T         (op_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_opq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(s2_fire),
      .o_push_ready(unused_opq_ready),
      .i_push_data (cand_r),
      .o_pop_valid (opq_valid),
      .i_pop_ready (opq_pop),
      .o_pop_data  (opq_head),
      .o_count     (unused_opq_cnt),
      .o_full      (opq_full),
      .o_empty     (unused_opq_empty)
  );

  pip_eg_t                      old_data;
  logic                         old_valid;
  logic    [$clog2(OLDD+1)-1:0] unused_old_cnt;
  logic                         unused_old_full;
  logic                         unused_old_empty;
  logic                         unused_old_ready;

  pip_fifo #(
      .DEPTH     (OLDD),
      .T         (pip_eg_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_old (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_rrsp.valid),
      .o_push_ready(unused_old_ready),
      .i_push_data (i_rrsp.data),
      .o_pop_valid (old_valid),
      .i_pop_ready (old_pop),
      .o_pop_data  (old_data),
      .o_count     (unused_old_cnt),
      .o_full      (unused_old_full),
      .o_empty     (unused_old_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------------------
  logic          m_data;
  logic          m_tok;
  logic          m_fire;
  logic [DB-1:0] m_v0;
  logic [DB-1:0] m_act;
  logic [DB-1:0] m_one;
  logic          m_chk;

  assign m_data = opq_head.kind != OP_NONE;
  assign m_tok = (opq_head.kind == OP_WRITE) || opq_head.last;
  // The load's completion waits for the bus-error check of its errored slots.
  assign m_chk = opq_head.last && i_chk_valid && (i_chk_idx == opq_head.idx);
  assign m_fire = opq_valid && (!m_data || i_eg_valid) &&
                  (!opq_head.needs_old || old_valid) && (!m_tok || i_credit_ok) && !m_chk;

  assign opq_pop = m_fire;
  assign o_eg_pop = m_fire && m_data;
  assign old_pop = m_fire && opq_head.needs_old;

  // v0 bit of the element holding each byte of EG j (element index (j*DB + x) >> eew)
  always_comb begin
    logic [  DB-1:0] c0;
    logic [DB/2-1:0] c1;
    logic [DB/4-1:0] c2;
    logic [DB/8-1:0] c3;
    c0 = i_v0[opq_head.j*DB+:DB];
    c1 = i_v0[opq_head.j*(DB/2)+:(DB/2)];
    c2 = i_v0[opq_head.j*(DB/4)+:(DB/4)];
    c3 = i_v0[opq_head.j*(DB/8)+:(DB/8)];
    for (int unsigned x = 0; x < DB; x++) begin
      case (opq_head.eew)
        2'd0:    m_v0[x] = c0[x];
        2'd1:    m_v0[x] = c1[x/2];
        2'd2:    m_v0[x] = c2[x/4];
        default: m_v0[x] = c3[x/8];
      endcase
    end
    m_act = opq_head.body & (opq_head.vm ? '1 : m_v0);
    m_one = (opq_head.body & ~m_act & {DB{opq_head.vma}}) |
            (opq_head.tail & {DB{opq_head.tail_one}});
  end

  always_comb begin
    o_tok         = '0;
    o_tok.valid   = m_fire && m_tok;
    o_tok.sb_id   = opq_head.sb_id;
    o_tok.word    = opq_head.word;
    o_tok.lane_we = (opq_head.kind == OP_WRITE) ? opq_head.lane_we : '0;
    o_tok.data    = i_eg_data;
    o_tok.old     = old_data;
    o_tok.be_new  = pip_eg_be_t'(m_act);
    o_tok.be_one  = pip_eg_be_t'(m_one);
    o_tok.last    = opq_head.last;
  end

  assign o_done_valid = m_fire && opq_head.last;
  assign o_done_idx   = opq_head.idx;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rreq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rreq.valid && !i_rgnt) |=> o_rreq.valid && $stable(
      o_rreq.word
  ) && $stable(
      o_rreq.sb_id
  ))
  else $error("pip_lsu_ld: old-destination request changed before its grant");

  a_old_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_rsv_r <= OC_W'(OLDD))
  else $error("pip_lsu_ld: old-destination queue over-reserved");

  a_old_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_pop |-> old_rsv_r != '0)
  else $error("pip_lsu_ld: old-destination reservation underflow");

  a_hz_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hz_req.valid && !i_hz_ok) |=> o_hz_req.valid && $stable(
      o_hz_req.wr_word
  ))
  else $error("pip_lsu_ld: hazard request changed before it was allowed");

  a_push_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pip_lsu_ld: load queue overflow");

  a_done_no_chk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> !(i_chk_valid && (i_chk_idx == o_done_idx)))
  else $error("pip_lsu_ld: a load completed while a bus-error check of it is in progress");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {act_r, cand_valid_r, opq_valid, i_credit_ok, i_chk_valid}
  ))
  else $error("pip_lsu_ld: control state unknown");
`endif

endmodule
