// pip_lsu_st: store data path. Takes issued stores in order (i_push, a 4-entry queue).
// Stepper (one EG per cycle) over the body EGs [vstart, vl) of the issued vl: S2 holds the EG
//   (registered o_hz_req with rd_valid[ROLE_VS3]) and, when the scoreboard allows the read, a
//   data-queue slot is free and the read register is free, loads the read register (o_rreq,
//   RQ_LSU_ST, held until i_rgnt). Data returns VRF_RD_LAT cycles after the grant, in grant
//   order, into a 4-entry data queue (the EG's description waits in a parallel queue).
// Aligner: per byte, WSTRB = body byte of an active element (v0 read here, after the hazard
//   check). With o = base mod DB != 0, beat r is bytes [DB-o, DB) of one EG followed by bytes
//   [0, DB-o) of the next; the first EG makes a beat only when lead is clear, and one more beat
//   is made from the last EG when the span needs it (one extra cycle). Beats go to a 4-entry W
//   queue (o_w_*), one per cycle. Stores without body elements produce no beat. The EGs of an
//   element store are not aligned here: the element splitter (pip_lsu_ste) takes them from the
//   data-queue head, or, for a strided or indexed segment store, the interleaver's image EGs
//   (o_sd_*, i_sd_pop), and pushes its beats into the W queue (i_ew_push, when o_ew_ready).
module pip_lsu_st
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Issued stores
    input  logic                           i_push,
    input  liq_idx_t                       i_push_idx,
    /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
    input  pip_iss_t                       i_push_iss,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_full,
    // LIQ state
    input  lsu_snap_t                      i_snap    [LIQ_DEPTH],
    input  lsu_span_t                      i_span    [LIQ_DEPTH],
    // Hazard check of the data read
    output pip_hz_req_t                    o_hz_req,
    input  logic                           i_hz_ok,
    // Store data read
    output pip_vrf_rreq_t                  o_rreq,
    input  logic                           i_rgnt,
    input  pip_vrf_rrsp_t                  i_rrsp,
    input  logic          [      VLEN-1:0] i_v0,
    // Aligned W beats
    output logic                           o_w_valid,
    input  logic                           i_w_pop,
    output logic          [AXI_DATA_W-1:0] o_w_data,
    output logic          [AXI_STRB_W-1:0] o_w_strb,
    // Element stores: data-queue head and W-queue pushes of the element splitter
    output logic                           o_sd_valid,
    output pip_eg_t                        o_sd_data,
    output logic          [      EG_W-2:0] o_sd_j,
    input  logic                           i_sd_pop,
    output logic                           o_ew_ready,
    input  logic                           i_ew_push,
    input  logic          [AXI_DATA_W-1:0] i_ew_data,
    input  logic          [AXI_STRB_W-1:0] i_ew_strb
);

  localparam int unsigned QD = 4;
  // A store-data slot is reserved at the request and freed when its data leaves the queue:
  // request register, VRF_RD_LAT cycles of read, queue write and pop take VRF_RD_LAT + 3
  // cycles, so that many slots keep one EG read per cycle.
  localparam int unsigned SDD = VRF_RD_LAT + 3;
  localparam int unsigned WD = 4;
  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned LG_EGS = $clog2(EGS_PER_REG);
  localparam int unsigned J_W = EG_W - 1;
  localparam int unsigned SC_W = $clog2(SDD + 1);

  typedef struct packed {
    liq_idx_t   idx;
    pip_sbid_t  sb_id;
    pip_vl_t    vl;
    pip_vl_t    vstart;
    logic       vm;
    logic [4:0] vd;
    logic [1:0] lg_fg;   // log2 registers of a field group (segment stores)
  } stq_t;

  // Description of one store-data EG
  typedef struct packed {
    logic             elem;   // EG of an element store (split by pip_lsu_ste)
    logic [DB-1:0]    body;
    logic [J_W-1:0]   j;
    logic [1:0]       eew;
    logic             vm;
    logic             first;
    logic             last;
    logic             lead;
    logic             trail;
    logic [LG_DB-1:0] o;
    // Segment stores (pip_lsu_sil)
    logic             seg;
    logic [2:0]       nf;
    logic [2:0]       f;
    logic             fblk;
    logic             lblk;
    logic [2:0]       p0;
    logic [2:0]       plast;
  } sdm_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wbeat_t;

  // ---------------------------------------------------------------------------------------
  // Store queue
  // ---------------------------------------------------------------------------------------
  stq_t                    q_in;
  stq_t                    q_head;
  logic                    q_valid;
  logic                    q_pop;
  logic [$clog2(QD+1)-1:0] unused_q_cnt;
  logic                    unused_q_empty;
  logic                    unused_q_ready;

  always_comb begin
    q_in.idx    = i_push_idx;
    q_in.sb_id  = i_push_iss.sb_id;
    q_in.vl     = i_push_iss.vl;
    q_in.vstart = i_push_iss.vstart;
    q_in.vm     = i_push_iss.dec.vm;
    q_in.vd     = i_push_iss.dec.vd;
    q_in.lg_fg  = (i_push_iss.dec.emul_vd > 4'sd0) ? i_push_iss.dec.emul_vd[1:0] : 2'd0;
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
  // Stepper S1
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t             h_sn;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_span_t             h_sp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [IMG_W-1:0] h_vsb;
  logic      [IMG_W-1:0] h_vlb;
  logic      [  J_W-1:0] h_j0;
  logic      [  J_W-1:0] h_j1;
  logic      [WIN_W-1:0] h_end;
  logic      [ BEAT_W:0] h_nbeat;
  logic      [ BEAT_W:0] h_negs;
  logic                  h_body;
  logic      [LG_DB-1:0] h_o;
  // Image bytes and EGs of the body (a segment store moves NF fields per element)
  logic      [IMG_W-1:0] h_ivsb;
  logic      [IMG_W-1:0] h_ivlb;
  logic      [  J_W-1:0] h_m0;
  logic      [  J_W-1:0] h_m1;
  logic      [      2:0] h_p0;
  logic      [      2:0] h_plast;

  assign h_sn    = i_snap[q_head.idx];
  assign h_sp    = i_span[q_head.idx];
  assign h_vsb   = IMG_W'(q_head.vstart) << h_sn.eew;
  assign h_vlb   = IMG_W'(q_head.vl) << h_sn.eew;
  assign h_j0    = J_W'(h_vsb >> LG_DB);
  assign h_j1    = J_W'((h_vlb - 1'b1) >> LG_DB);
  assign h_body  = q_head.vstart < q_head.vl;
  assign h_o     = h_sn.base[LG_DB-1:0];
  assign h_ivsb  = nf_mul(IMG_W'(q_head.vstart), h_sn.nf) << h_sn.eew;
  assign h_ivlb  = nf_mul(IMG_W'(q_head.vl), h_sn.nf) << h_sn.eew;
  assign h_m0    = J_W'(h_ivsb >> LG_DB);
  assign h_m1    = J_W'((h_ivlb - 1'b1) >> LG_DB);
  assign h_p0    = 3'(h_m0 - J_W'(nf_mul(IMG_W'(h_j0), h_sn.nf)));
  assign h_plast = 3'(h_m1 - J_W'(nf_mul(IMG_W'(h_j1), h_sn.nf)));
  assign h_end   = WIN_W'(h_sp.s_lo) + WIN_W'(h_ivlb - h_ivsb) - 1'b1;
  assign h_nbeat = (BEAT_W + 1)'(h_end >> LG_DB) - (BEAT_W + 1)'(h_sp.s_lo >> LG_DB) + 1'b1;
  assign h_negs  = (BEAT_W + 1)'(h_m1 - h_m0) + 1'b1;

  logic                  act_r;
  pip_sbid_t             sb_r;
  pip_word_t             vdw_r;
  logic      [  J_W-1:0] j_r;
  logic      [  J_W-1:0] jlast_r;
  logic                  first_r;
  logic      [IMG_W-1:0] vsb_r;
  logic      [IMG_W-1:0] vlb_r;
  logic      [      1:0] eew_r;
  logic                  vm_r;
  logic                  elem_r;
  logic                  lead_r;
  logic                  trail_r;
  logic      [LG_DB-1:0] o_r;
  logic                  seg_r;
  logic      [      2:0] nf_r;
  logic      [      2:0] f_r;
  pip_word_t             g_r;
  pip_word_t             fofs_r;
  logic      [  J_W-1:0] j0_r;
  logic      [      2:0] p0_r;
  logic      [      2:0] plast_r;

  sdm_t                  s1_m;
  pip_word_t             s1_word;
  logic                  s1_last;
  logic                  s1_adv;
  logic                  load;
  logic                  cand_valid_r;
  logic                  s2_fire;

  always_comb begin
    logic [IMG_W-1:0] b;
    for (int unsigned x = 0; x < DB; x++) begin
      b            = IMG_W'({j_r, LG_DB'(x)});
      s1_m.body[x] = (b >= vsb_r) && (b < vlb_r);
    end
    s1_m.elem  = elem_r;
    s1_m.j     = j_r;
    s1_m.eew   = eew_r;
    s1_m.vm    = vm_r;
    s1_m.first = first_r;
    s1_m.last  = (j_r == jlast_r) && (f_r == nf_r);
    s1_m.lead  = lead_r;
    s1_m.trail = trail_r;
    s1_m.o     = o_r;
    s1_m.seg   = seg_r;
    s1_m.nf    = nf_r;
    s1_m.f     = f_r;
    s1_m.fblk  = j_r == j0_r;
    s1_m.lblk  = j_r == jlast_r;
    s1_m.p0    = p0_r;
    s1_m.plast = plast_r;
    s1_word    = vdw_r + fofs_r + pip_word_t'(j_r);
    s1_last    = (j_r == jlast_r) && (f_r == nf_r);
  end

  assign s1_adv = act_r && (!cand_valid_r || s2_fire);
  // Stores without body elements are passed in the cycle they reach the head.
  assign load   = q_valid && (!act_r || (s1_adv && s1_last));
  assign q_pop  = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
    end else if (load) begin
      act_r <= h_body;
    end else if (s1_adv && s1_last) begin
      act_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      sb_r    <= q_head.sb_id;
      vdw_r   <= pip_word_t'(q_head.vd) << LG_EGS;
      j_r     <= h_j0;
      jlast_r <= h_j1;
      first_r <= 1'b1;
      vsb_r   <= h_vsb;
      vlb_r   <= h_vlb;
      eew_r   <= h_sn.eew;
      vm_r    <= q_head.vm;
      elem_r  <= h_sn.elem;
      lead_r  <= h_sp.lead && (h_o != '0);
      trail_r <= (h_o != '0) && (h_nbeat != (h_negs - (BEAT_W + 1)'(h_sp.lead)));
      o_r     <= h_o;
      // Strided and indexed segment stores read and interleave their fields like unit-stride
      // ones; their image EGs then go to the element splitter.
      seg_r   <= h_sn.nf != 3'd0;
      nf_r    <= h_sn.nf;
      f_r     <= '0;
      g_r     <= pip_word_t'(EGS_PER_REG) << q_head.lg_fg;
      fofs_r  <= '0;
      j0_r    <= h_j0;
      p0_r    <= h_p0;
      plast_r <= h_plast;
    end else if (s1_adv) begin
      // Segment stores read EG j of every field group, f = 0 .. nf, before EG j + 1.
      first_r <= 1'b0;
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
  // Stepper S2 and the data read
  // ---------------------------------------------------------------------------------------
  sdm_t                 cand_m_r;
  pip_sbid_t            cand_sb_r;
  pip_word_t            cand_word_r;
  logic                 rq_valid_r;
  pip_sbid_t            rq_sb_r;
  pip_word_t            rq_word_r;
  logic      [SC_W-1:0] sd_rsv_r;
  logic                 sd_pop;

  assign s2_fire = cand_valid_r && i_hz_ok && (!rq_valid_r || i_rgnt) && (sd_rsv_r < SC_W'(SDD));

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
    if (s1_adv) begin
      cand_m_r    <= s1_m;
      cand_sb_r   <= sb_r;
      cand_word_r <= s1_word;
    end
  end

  always_comb begin
    o_hz_req                    = '0;
    o_hz_req.valid              = cand_valid_r;
    o_hz_req.sb_id              = cand_sb_r;
    o_hz_req.rd_valid[ROLE_VS3] = cand_valid_r;
    o_hz_req.rd_word[ROLE_VS3]  = cand_word_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
      sd_rsv_r   <= '0;
    end else begin
      if (s2_fire) rq_valid_r <= 1'b1;
      else if (i_rgnt) rq_valid_r <= 1'b0;
      sd_rsv_r <= sd_rsv_r + SC_W'(s2_fire) - SC_W'(sd_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_fire) begin
      rq_sb_r   <= cand_sb_r;
      rq_word_r <= cand_word_r;
    end
  end

  always_comb begin
    o_rreq.valid = rq_valid_r;
    o_rreq.sb_id = rq_sb_r;
    o_rreq.role  = ROLE_VS3;
    o_rreq.word  = rq_word_r;
  end

  // Descriptions of requested EGs, in request (= grant = response) order. A description is
  // stored once: it stays in u_md until its data leaves the data queue, so the head of u_md
  // describes the head of u_sd (both in request order; u_md holds the requests in flight and
  // the queued data, at most SDD by the slot reservation).
  sdm_t                     md_head;
  logic                     md_valid;
  logic [$clog2(SDD+1)-1:0] unused_md_cnt;
  logic                     unused_md_full;
  logic                     unused_md_empty;
  logic                     unused_md_ready;

  pip_fifo #(
      .DEPTH     (SDD),
      .T         (sdm_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_md (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(s2_fire),
      .o_push_ready(unused_md_ready),
      .i_push_data (cand_m_r),
      .o_pop_valid (md_valid),
      .i_pop_ready (sd_pop),
      .o_pop_data  (md_head),
      .o_count     (unused_md_cnt),
      .o_full      (unused_md_full),
      .o_empty     (unused_md_empty)
  );

  pip_eg_t                     sd_head_data;
  logic                        sd_valid;
  logic    [$clog2(SDD+1)-1:0] unused_sd_cnt;
  logic                        unused_sd_full;
  logic                        unused_sd_empty;
  logic                        unused_sd_ready;

  pip_fifo #(
      .DEPTH     (SDD),
      .T         (pip_eg_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_sd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_rrsp.valid),
      .o_push_ready(unused_sd_ready),
      .i_push_data (i_rrsp.data),
      .o_pop_valid (sd_valid),
      .i_pop_ready (sd_pop),
      .o_pop_data  (sd_head_data),
      .o_count     (unused_sd_cnt),
      .o_full      (unused_sd_full),
      .o_empty     (unused_sd_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Aligner
  // ---------------------------------------------------------------------------------------
  logic                wq_full;
  logic                trail_pend_r;
  logic   [ LG_DB-1:0] trail_o_r;
  logic   [  DLEN-1:0] prev_r;
  logic   [    DB-1:0] prev_strb_r;
  logic   [    DB-1:0] a_v0;
  logic   [    DB-1:0] a_strb;
  logic   [  DLEN-1:0] a_cur;
  logic   [    DB-1:0] a_cur_strb;
  logic   [  DLEN-1:0] a_prev;
  logic   [    DB-1:0] a_prev_strb;
  logic   [ LG_DB-1:0] a_o;
  logic                a_emit;
  logic                a_fire;
  logic   [2*DLEN-1:0] pair;
  logic   [  2*DB-1:0] pair_strb;
  logic   [   LG_DB:0] a_sh;
  wbeat_t              wb_in;

  always_comb begin
    logic [  DB-1:0] c0;
    logic [DB/2-1:0] c1;
    logic [DB/4-1:0] c2;
    logic [DB/8-1:0] c3;
    c0 = i_v0[md_head.j*DB+:DB];
    c1 = i_v0[md_head.j*(DB/2)+:(DB/2)];
    c2 = i_v0[md_head.j*(DB/4)+:(DB/4)];
    c3 = i_v0[md_head.j*(DB/8)+:(DB/8)];
    for (int unsigned x = 0; x < DB; x++) begin
      case (md_head.eew)
        2'd0:    a_v0[x] = c0[x];
        2'd1:    a_v0[x] = c1[x/2];
        2'd2:    a_v0[x] = c2[x/4];
        default: a_v0[x] = c3[x/8];
      endcase
    end
    a_strb = md_head.body & (md_head.vm ? '1 : a_v0);
  end

  // Aligner input: image EGs of the interleaver (segment stores), else the data-queue head.
  // A one-field store's EG waits until the interleaver has emitted every block before it.
  logic             sil_valid;
  logic             sil_elem;
  logic             sil_es;
  logic [ DLEN-1:0] sil_data;
  logic [   DB-1:0] sil_strb;
  logic             sil_first;
  logic             sil_last;
  logic             sil_lead;
  logic             sil_trail;
  logic [LG_DB-1:0] sil_o;
  logic             sil_take;
  logic             sil_in_take;
  logic             sil_empty;
  logic             ag_valid;
  logic [ DLEN-1:0] ag_data;
  logic [   DB-1:0] ag_strb;
  logic             ag_first;
  logic             ag_last;
  logic             ag_lead;
  logic             ag_trail;
  logic [LG_DB-1:0] ag_o;

  pip_lsu_sil u_sil (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (sd_valid && md_head.seg),
      .i_in_data  (DLEN'(sd_head_data)),
      .i_in_strb  (a_strb),
      .i_in_nf    (md_head.nf),
      .i_in_eew   (md_head.eew),
      .i_in_f     (md_head.f),
      .i_in_fblk  (md_head.fblk),
      .i_in_lblk  (md_head.lblk),
      .i_in_p0    (md_head.p0),
      .i_in_plast (md_head.plast),
      .i_in_lead  (md_head.lead),
      .i_in_trail (md_head.trail),
      .i_in_o     (md_head.o),
      .i_in_elem  (md_head.elem),
      .o_in_take  (sil_in_take),
      .o_out_valid(sil_valid),
      .o_out_elem (sil_elem),
      .o_out_data (sil_data),
      .o_out_strb (sil_strb),
      .o_out_first(sil_first),
      .o_out_last (sil_last),
      .o_out_lead (sil_lead),
      .o_out_trail(sil_trail),
      .o_out_o    (sil_o),
      .i_out_take (sil_take),
      .o_empty    (sil_empty)
  );

  // An image EG of a strided or indexed segment store goes to the element splitter.
  assign sil_es = sil_valid && sil_elem;

  always_comb begin
    if (sil_valid) begin
      ag_valid = !sil_elem;
      ag_data  = sil_data;
      ag_strb  = sil_strb;
      ag_first = sil_first;
      ag_last  = sil_last;
      ag_lead  = sil_lead;
      ag_trail = sil_trail;
      ag_o     = sil_o;
    end else begin
      ag_valid = sd_valid && !md_head.elem && !md_head.seg && sil_empty;
      ag_data  = DLEN'(sd_head_data);
      ag_strb  = a_strb;
      ag_first = md_head.first;
      ag_last  = md_head.last;
      ag_lead  = md_head.lead;
      ag_trail = md_head.trail;
      ag_o     = md_head.o;
    end
  end

  // The trailing beat takes the cycle after the store's last EG.
  always_comb begin
    if (trail_pend_r) begin
      a_cur       = '0;
      a_cur_strb  = '0;
      a_prev      = prev_r;
      a_prev_strb = prev_strb_r;
      a_o         = trail_o_r;
      a_emit      = 1'b1;
    end else begin
      a_cur       = ag_data;
      a_cur_strb  = ag_strb;
      a_prev      = ag_first ? '0 : prev_r;
      a_prev_strb = ag_first ? '0 : prev_strb_r;
      a_o         = ag_o;
      a_emit      = (ag_o == '0) || !ag_first || !ag_lead;
    end
    a_sh      = (LG_DB + 1)'(DB) - (LG_DB + 1)'(a_o);
    pair      = {a_cur, a_prev};
    pair_strb = {a_cur_strb, a_prev_strb};
    if (a_o == '0) begin
      wb_in.data = a_cur;
      wb_in.strb = a_cur_strb;
    end else begin
      wb_in.data = DLEN'(pair >> {a_sh, 3'b000});
      wb_in.strb = DB'(pair_strb >> a_sh);
    end
  end

  assign a_fire = (trail_pend_r || ag_valid) && !wq_full;
  assign sil_take = (a_fire && !trail_pend_r && sil_valid) || (i_sd_pop && sil_es);
  assign sd_pop = (a_fire && !trail_pend_r && !sil_valid) || (i_sd_pop && !sil_es) || sil_in_take;

  // Element stores: the splitter pushes only when the span aligner cannot. A one-field element
  // store's EG waits until the interleaver is empty, so its W beats follow those of an older
  // segment store.
  assign o_sd_valid = !trail_pend_r &&
      (sil_es || (sd_valid && md_head.elem && !md_head.seg && sil_empty));
  assign o_sd_data = sil_es ? pip_eg_t'(sil_data) : sd_head_data;
  assign o_sd_j = md_head.j;
  assign o_ew_ready = !wq_full && !trail_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trail_pend_r <= 1'b0;
    end else if (a_fire) begin
      trail_pend_r <= !trail_pend_r && ag_last && ag_trail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_fire && !trail_pend_r) begin
      prev_r      <= a_cur;
      prev_strb_r <= a_cur_strb;
      trail_o_r   <= ag_o;
    end
  end

  wbeat_t wq_head;
  wbeat_t wq_in_elem;

  assign wq_in_elem.data = i_ew_data;
  assign wq_in_elem.strb = i_ew_strb;
  logic [$clog2(WD+1)-1:0] unused_wq_cnt;
  logic                    unused_wq_empty;
  logic                    unused_wq_ready;

  pip_fifo #(
      .DEPTH     (WD),
      .T         (wbeat_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_wq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid((a_fire && a_emit) || i_ew_push),
      .o_push_ready(unused_wq_ready),
      .i_push_data (i_ew_push ? wq_in_elem : wb_in),
      .o_pop_valid (o_w_valid),
      .i_pop_ready (i_w_pop),
      .o_pop_data  (wq_head),
      .o_count     (unused_wq_cnt),
      .o_full      (wq_full),
      .o_empty     (unused_wq_empty)
  );

  assign o_w_data = wq_head.data;
  assign o_w_strb = wq_head.strb;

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
  else $error("pip_lsu_st: store data request changed before its grant");

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rrsp.valid |-> md_valid)
  else $error("pip_lsu_st: store data without a request");

  a_sd_rsv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sd_rsv_r <= SC_W'(SDD))
  else $error("pip_lsu_st: store data queue over-reserved");

  a_hz_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hz_req.valid && !i_hz_ok) |=> o_hz_req.valid &&
                                     $stable(
      o_hz_req.rd_word[ROLE_VS3]
  ))
  else $error("pip_lsu_st: hazard request changed before it was allowed");

  a_push_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pip_lsu_st: store queue overflow");

  a_ew_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ew_push |-> o_ew_ready && !(a_fire && a_emit))
  else $error("pip_lsu_st: element beat pushed while the W queue cannot take it");

  a_sd_pop_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sd_pop |-> o_sd_valid)
  else $error("pip_lsu_st: element store data popped while none is shown");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {act_r, cand_valid_r, sd_valid, trail_pend_r}
  ))
  else $error("pip_lsu_st: control state unknown");
`endif

endmodule
