// pip_perm_slide: slide and vcompress datapath of the permute unit (the PERM specification,
// "Datapaths", slides and vcompress).
// Function: slides rotate each source EG by the byte offset of the slide and combine it with
//   the part of the previous source EG held from the last step; vcompress packs the selected
//   elements of each source EG to its low slots, rotates them to the running count and
//   appends them to the held partial destination EG, emitting every completed EG; its TAIL
//   steps emit the rest of the destination group.
// Latency: a step's pre-token is registered at the end of D0 + 3 (token on o_res at D0 + 5).
//   D-1: mask bits of a vcompress source EG (from the held mask word, or bypassed from a
//   MASKW in its D0). D0: prefix counts. D1: packing. D2: rotation, running count. D3: combine
//   with the held EG, zero limit, scalar insert. One step per cycle, no stall.
module pip_perm_slide
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_scan_en = 1'b0,
    // Step one cycle before its data cycle (look-ahead)
    input  logic                    i_pre_valid,
    // Each datapath uses the step fields of its own kinds only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pip_perm_step_t          i_pre,
    /* verilator lint_on UNUSEDSIGNAL */
    // Step in its data cycle D0, its data and v0 bits
    input  logic                    i_d0_valid,
    input  pip_perm_step_t          i_d0,
    input  pip_eg_t                 i_data,
    input  logic           [DB-1:0] i_v0b,
    // Pre-token and returned result credit (registered)
    output pip_perm_pre_t           o_pre,
    output logic                    o_refund,
    // vcompress packed count: first destination EG the source pass does not complete
    // (registered, one pulse per instruction at the D1 + 1 of its last MASKW)
    output logic                    o_cmp_done,
    output logic           [ J_W:0] o_cmp_d
);

  localparam int unsigned CK_W = DB_L2 + 1;  // element count of one EG, 0 .. DB
  localparam int unsigned DC_W = J_W + 1;  // complete destination EGs of vcompress

  // ---------------------------------------------------------------------------------------
  // Cycle D-1: mask bits of a vcompress source EG
  // ---------------------------------------------------------------------------------------
  logic [DLEN-1:0] cmask_r;  // vs1 mask word of vcompress
  logic [DLEN-1:0] cmask_src;
  logic            d0_mw;  // the D0 step loads the mask word
  logic            pre_src;  // the look-ahead step is a vcompress SRC
  logic [  DB-1:0] pre_sh;
  logic [  DB-1:0] pre_bits;
  logic [  DB-1:0] m_r;  // mask bits of the step entering D0

  assign d0_mw = i_d0_valid && (i_d0.path == PATH_SLIDE) && (i_d0.kind == K_MASKW);
  assign pre_src = i_pre_valid && (i_pre.path == PATH_SLIDE) && (i_pre.kind == K_SRC) &&
      (i_pre.op == PERM_COMPRESS);
  assign cmask_src = d0_mw ? DLEN'(i_data) : cmask_r;
  // Bit position of source EG vj in its mask word: (vj * EPE) mod DLEN.
  assign pre_sh = DB'(cmask_src >> (((DLEN_L2 + J_W)'(i_pre.vj) << (DB_L2 - 32'(i_pre.eew))) &
                                (DLEN_L2 + J_W)'(DLEN - 1)));
  assign pre_bits = pre_sh & f_eslots(i_pre.eew) & f_below_db(i_pre.hi_c);

  logic cmask_clk;

  pip_icg u_icg_cmask (
      .i_clk    (i_clk),
      .i_en     (d0_mw),
      .i_test_en(i_scan_en),
      .o_clk    (cmask_clk)
  );

  always_ff @(posedge cmask_clk) begin
    cmask_r <= DLEN'(i_data);
  end

  logic m_clk;

  pip_icg u_icg_m (
      .i_clk    (i_clk),
      .i_en     (pre_src),
      .i_test_en(i_scan_en),
      .o_clk    (m_clk)
  );

  always_ff @(posedge m_clk) begin
    m_r <= pre_bits;
  end

  // ---------------------------------------------------------------------------------------
  // Packed count of vcompress: D0 of each MASKW counts its selected bits below vl per lane
  // (hi_c is in bits of the mask word); D1 adds them to the running total; the last mask
  // word reports D = total / EPE.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PC_W = 7;  // population count of a lane word
  logic [  DLEN-1:0]           mw_bits;
  logic [NLANES-1:0][PC_W-1:0] mw_pc;
  logic                        p_valid_r;
  logic                        p_first_r;
  logic                        p_last_r;
  logic [       1:0]           p_eew_r;
  logic [NLANES-1:0][PC_W-1:0] p_pc_r;
  logic [ CNT_W-1:0]           tot_r;
  logic [ CNT_W-1:0]           tot;
  logic                        mw_last;

  assign mw_bits = DLEN'(i_data) & f_below_dlen(i_d0.hi_c);
  assign mw_last = (i_d0.vj >> (3 + 32'(i_d0.eew))) == (i_d0.jhi >> (3 + 32'(i_d0.eew)));

  for (genvar l = 0; l < NLANES; l++) begin : gen_mw_pc
    pip_popcount #(
        .WIDTH(64)
    ) u_pc (
        .i_data (mw_bits[64*l+:64]),
        .o_count(mw_pc[l])
    );
  end

  always_comb begin
    tot = p_first_r ? '0 : tot_r;
    for (int unsigned l = 0; l < NLANES; l++) tot = tot + CNT_W'(p_pc_r[l]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r  <= 1'b0;
      o_cmp_done <= 1'b0;
    end else begin
      p_valid_r  <= d0_mw && (i_d0.op == PERM_COMPRESS);
      o_cmp_done <= p_valid_r && p_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d0_mw) begin
      p_first_r <= i_d0.first;
      p_last_r  <= mw_last;
      p_eew_r   <= i_d0.eew;
      p_pc_r    <= mw_pc;
    end
    if (p_valid_r) begin
      tot_r   <= tot;
      o_cmp_d <= (J_W + 1)'(tot >> (DB_L2 - 32'(p_eew_r)));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cycle D0: exclusive prefix counts of the mask bits (Kogge-Stone), register the EG
  // ---------------------------------------------------------------------------------------
  logic                                d0_go;
  logic           [  DB-1:0][CK_W-1:0] ks;  // inclusive prefix counts
  logic           [  DB-1:0][CK_W-1:0] pre_cnt;
  logic                                a_valid_r;
  pip_perm_step_t                      a_r;
  pip_eg_t                             a_data_r;
  logic           [  DB-1:0]           a_m_r;
  logic           [  DB-1:0][CK_W-1:0] a_pre_r;
  logic           [CK_W-1:0]           a_ck_r;
  logic           [  DB-1:0]           a_v0b_r;

  assign d0_go = i_d0_valid && (i_d0.path == PATH_SLIDE) && (i_d0.kind != K_OLD) &&
      (i_d0.kind != K_MASKW);

  always_comb begin
    logic [DB-1:0][CK_W-1:0] cur;
    logic [DB-1:0][CK_W-1:0] nxt;
    for (int unsigned e = 0; e < DB; e++) cur[e] = CK_W'(m_r[e]);
    for (int unsigned l = 0; l < DB_L2; l++) begin
      for (int unsigned e = 0; e < DB; e++) begin
        if (e >= (1 << l)) nxt[e] = cur[e] + cur[e-(1<<l)];
        else nxt[e] = cur[e];
      end
      cur = nxt;
    end
    ks = cur;
    for (int unsigned e = 0; e < DB; e++) pre_cnt[e] = cur[e] - CK_W'(m_r[e]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= d0_go;
  end

  logic a_clk;

  pip_icg u_icg_a (
      .i_clk    (i_clk),
      .i_en     (d0_go),
      .i_test_en(i_scan_en),
      .o_clk    (a_clk)
  );

  always_ff @(posedge a_clk) begin
    a_r      <= i_d0;
    a_data_r <= i_data;
    a_m_r    <= m_r;
    a_pre_r  <= pre_cnt;
    a_ck_r   <= ks[DB-1];
    a_v0b_r  <= i_v0b;
  end

  // ---------------------------------------------------------------------------------------
  // Cycle D1: pack the selected elements of a vcompress EG (slot t takes the element whose
  // prefix count is t; a slot without one is zero)
  // ---------------------------------------------------------------------------------------
  logic           [     3:0][DLEN-1:0] pk;
  pip_eg_t                             b_data;
  logic                                a_cmp;
  logic                                b_valid_r;
  pip_perm_step_t                      b_r;
  pip_eg_t                             b_data_r;
  logic           [CK_W-1:0]           b_ck_r;
  logic           [  DB-1:0]           b_v0b_r;

  logic           [DLEN-1:0]           a_flat;
  assign a_flat = DLEN'(a_data_r);

  for (genvar u = 0; u < 4; u++) begin : gen_pack
    localparam int unsigned EW = 8 << u;
    localparam int unsigned NE = DB >> u;
    always_comb begin
      pk[u] = '0;
      for (int unsigned t = 0; t < NE; t++) begin
        for (int unsigned e = t; e < NE; e++) begin
          if (a_m_r[e] && (a_pre_r[e] == CK_W'(t))) pk[u][t*EW+:EW] |= a_flat[e*EW+:EW];
        end
      end
    end
  end

  assign a_cmp  = (a_r.op == PERM_COMPRESS) && (a_r.kind == K_SRC);
  assign b_data = a_cmp ? pip_eg_t'(pk[a_r.eew]) : a_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= a_valid_r;
  end

  logic b_clk;

  pip_icg u_icg_b (
      .i_clk    (i_clk),
      .i_en     (a_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (b_clk)
  );

  always_ff @(posedge b_clk) begin
    b_r      <= a_r;
    b_data_r <= b_data;
    b_ck_r   <= a_ck_r;
    b_v0b_r  <= a_v0b_r;
  end

  // ---------------------------------------------------------------------------------------
  // Cycle D2: rotation; running count of vcompress
  // ---------------------------------------------------------------------------------------
  logic           [CNT_W-1:0]      cnt_r;
  logic           [CNT_W-1:0]      cnt_eff;
  logic           [ CK_W-1:0]      off;  // cnt mod EPE
  logic           [ DC_W-1:0]      dcur;  // cnt / EPE
  logic           [DB_L2-1:0]      shift;
  logic           [ 2*DB-1:0][7:0] win;
  logic                            b_cmp;
  logic                            c_valid_r;
  // Each datapath uses the step fields of its own kinds only.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_step_t                  c_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ 2*DB-1:0][7:0] c_win_r;
  logic           [ CK_W-1:0]      c_off_r;
  logic           [ DC_W-1:0]      c_dcur_r;
  logic           [ CK_W-1:0]      c_ck_r;
  logic           [   DB-1:0]      c_v0b_r;

  assign b_cmp   = (b_r.op == PERM_COMPRESS) && (b_r.kind == K_SRC);
  assign cnt_eff = (b_cmp && b_r.first) ? '0 : cnt_r;
  assign off     = CK_W'(cnt_eff & CNT_W'((DB >> b_r.eew) - 1));
  assign dcur    = DC_W'(cnt_eff >> (DB_L2 - 32'(b_r.eew)));
  assign shift   = b_cmp ? DB_L2'(off << b_r.eew) : b_r.rot;

  pip_perm_rot u_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (b_data_r),
      .i_shift(shift),
      .o_win  (win)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r && b_cmp) cnt_r <= cnt_eff + CNT_W'(b_ck_r);
  end

  logic c_clk;

  pip_icg u_icg_c (
      .i_clk    (i_clk),
      .i_en     (b_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (c_clk)
  );

  always_ff @(posedge c_clk) begin
    c_r      <= b_r;
    c_win_r  <= win;
    c_off_r  <= off;
    c_dcur_r <= dcur;
    c_ck_r   <= b_ck_r;
    c_v0b_r  <= b_v0b_r;
  end

  // ---------------------------------------------------------------------------------------
  // Cycle D3: combine with the held EG, zero limit, scalar insert, pre-token
  // ---------------------------------------------------------------------------------------
  logic          [   DB-1:0][7:0] held_r;
  logic          [   DB-1:0][7:0] held_eff;
  logic          [   DB-1:0][7:0] comb;
  logic          [   DB-1:0][7:0] sl_out;
  logic          [   DB-1:0]      zero_b;  // bytes of element slots at or above zl_c
  logic          [   DB-1:0]      ins_b;  // bytes of the inserted element
  logic          [OFS_W-1:0]      ins_slot;
  logic          [OFS_W-1:0]      epe;
  logic                           c_cmp;
  logic                           c_tail;
  logic                           wrap;
  logic          [ DC_W-1:0]      w;
  // The slide datapath has no mask-layout or scalar fields.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_pre_t                  pre;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           refund;

  assign c_cmp    = (c_r.op == PERM_COMPRESS) && (c_r.kind == K_SRC);
  assign c_tail   = (c_r.kind == K_TAIL);
  assign epe      = OFS_W'(DB) >> c_r.eew;
  // The first SRC of vcompress, and of a slide without a PRIME step, starts from zero.
  assign held_eff = ((c_r.kind == K_SRC) && c_r.first) ? '0 : held_r;
  assign comb     = c_win_r[DB-1:0] | held_eff;
  assign wrap     = ((OFS_W'(c_off_r) + OFS_W'(c_ck_r)) >= epe);
  assign w        = DC_W'(c_r.vj);
  assign ins_slot = c_r.ins0 ? '0 : (c_r.hi_c - OFS_W'(1));
  assign zero_b   = f_slot_to_byte(~f_below_db(c_r.zl_c), c_r.eew);
  assign ins_b    = f_slot_to_byte(DB'(1) << ins_slot, c_r.eew);
  // Bytes of a TAIL's elements below the packed count (its new elements)
  logic [DB-1:0] tnew_b;
  assign tnew_b = f_slot_to_byte(f_below_db((w == c_dcur_r) ? OFS_W'(c_off_r) : '0), c_r.eew);

  always_comb begin
    for (int unsigned b = 0; b < DB; b++) begin
      if (zero_b[b]) sl_out[b] = 8'h00;
      else sl_out[b] = comb[b];
      if ((c_r.ins0 || c_r.ins1) && ins_b[b]) begin
        sl_out[b] = c_r.xs[8*(b&((1<<c_r.eew)-1))+:8];
      end
    end
  end

  always_comb begin
    pre         = '0;
    refund      = 1'b0;
    pre.sb_id   = c_r.sb_id;
    pre.word    = c_r.wbase + pip_word_t'(c_r.vj);
    pre.last    = c_r.last;
    pre.tk      = TK_ELEM;
    pre.eew     = c_r.eew;
    pre.lo_c    = c_r.lo_c;
    pre.hi_c    = c_r.hi_c;
    pre.ob_c    = c_r.ob_c;
    pre.mask_en = c_r.mask_en;
    pre.vma     = c_r.vma;
    pre.vta     = c_r.vta;
    pre.v0b     = c_v0b_r;
    pre.pop_old = c_r.use_old;
    if (c_r.op != PERM_COMPRESS) begin
      // Slides: PRIME only fills the held EG
      pre.valid = (c_r.kind == K_SRC);
      pre.data  = pip_eg_t'(sl_out);
    end else if (c_cmp) begin
      // A completed destination EG: every element new
      pre.valid   = wrap;
      pre.word    = c_r.wbase + pip_word_t'(c_dcur_r);
      pre.lo_c    = '0;
      pre.hi_c    = epe;
      pre.mask_en = 1'b0;
      pre.data    = pip_eg_t'(comb);
      refund      = !wrap;
    end else if (c_tail) begin
      // Tail steps start at the first EG the source pass did not complete (w >= D). With
      // vta = 0 the step read its old destination word (unrotated in the low window half):
      // the elements from the packed count on keep it and every element is sent as new.
      pre.lo_c    = '0;
      pre.mask_en = 1'b0;
      pre.valid   = 1'b1;
      pre.hi_c    = (w == c_dcur_r) ? OFS_W'(c_off_r) : '0;
      pre.data    = pip_eg_t'(held_r);
      if (!c_r.vta) begin
        for (int unsigned b = 0; b < DB; b++) begin
          if (!tnew_b[b]) pre.data[b/8][8*(b%8)+:8] = c_win_r[b];
        end
        pre.hi_c = epe;
      end
    end
  end

  logic held_new;  // the held EG takes the upper window half
  logic held_en;
  logic held_clk;

  assign held_new = c_valid_r && (c_r.kind == K_PRIME ||
      (c_r.kind == K_SRC && c_r.op != PERM_COMPRESS));
  assign held_en = held_new || (c_valid_r && c_cmp);

  pip_icg u_icg_held (
      .i_clk    (i_clk),
      .i_en     (held_en),
      .i_test_en(i_scan_en),
      .o_clk    (held_clk)
  );

  always_ff @(posedge held_clk) begin
    held_r <= (held_new || wrap) ? c_win_r[2*DB-1:DB] : comb;
  end

  pip_perm_pre_t pre_dat_r;  // data fields, on a clock gate
  logic pre_valid_r;
  logic pre_pop_old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r   <= 1'b0;
      pre_pop_old_r <= 1'b0;
      o_refund      <= 1'b0;
    end else begin
      pre_valid_r   <= c_valid_r && pre.valid;
      pre_pop_old_r <= c_valid_r && pre.pop_old;
      o_refund      <= c_valid_r && refund;
    end
  end

  logic pre_clk;

  pip_icg u_icg_pre (
      .i_clk    (i_clk),
      .i_en     (c_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (pre_clk)
  );

  always_ff @(posedge pre_clk) begin
    pre_dat_r.sb_id   <= pre.sb_id;
    pre_dat_r.word    <= pre.word;
    pre_dat_r.last    <= pre.last;
    pre_dat_r.tk      <= pre.tk;
    pre_dat_r.eew     <= pre.eew;
    pre_dat_r.lo_c    <= pre.lo_c;
    pre_dat_r.hi_c    <= pre.hi_c;
    pre_dat_r.ob_c    <= pre.ob_c;
    pre_dat_r.mask_en <= pre.mask_en;
    pre_dat_r.vma     <= pre.vma;
    pre_dat_r.vta     <= pre.vta;
    pre_dat_r.v0b     <= pre.v0b;
    pre_dat_r.data    <= pre.data;
    pre_dat_r.mnew    <= '0;
    pre_dat_r.mone    <= '0;
    pre_dat_r.fflags  <= '0;
    pre_dat_r.xres    <= '0;
    pre_dat_r.valid   <= 1'b0;
    pre_dat_r.pop_old <= 1'b0;
  end

  always_comb begin
    o_pre = pre_dat_r;
    o_pre.valid = pre_valid_r;
    o_pre.pop_old = pre_pop_old_r;
  end

`ifndef SYNTHESIS
  a_lookahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    pre_src |=> i_d0_valid && (i_d0.kind == K_SRC) && (i_d0.op == PERM_COMPRESS))
  else $error("pip_perm_slide: look-ahead step did not reach its data cycle");
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    c_valid_r && c_cmp |-> (OFS_W'(c_ck_r) <= epe))
  else $error("pip_perm_slide: more packed elements than slots");
  a_tail_from_d :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    c_valid_r && c_tail |-> (w >= c_dcur_r))
  else $error("pip_perm_slide: vcompress tail step for an EG its source pass wrote");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {a_valid_r, b_valid_r, c_valid_r, o_pre.valid, o_refund}
  ))
  else $error("pip_perm_slide: control unknown");
`endif

endmodule : pip_perm_slide
