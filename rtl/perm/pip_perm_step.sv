// pip_perm_step: instruction queue, step generator and hazard stage of the permute and
// reduction unit (the PERM specification, "Steps" and "Hazards").
// Function: accepted instructions get their descriptor (pip_perm_desc) and wait in a 2-entry
//   queue; the head is stepped one step per cycle into the hazard-stage register, whose
//   o_hz_req is checked by the scoreboard; a step launches with i_hz_ok (or without a check)
//   when the launched-step queue has room and the credits it needs are available.
// Handshakes: issue valid/ready (ready = instruction queue not full, registered); o_hz_req held
//   until launch; o_hz_nxt (look-ahead) is the request o_hz_req shows in the next cycle, the
//   input of the hazard-stage register; o_launch pushes o_step into the launched-step queue.
// Latency: acceptance in cycle t, first step in the hazard stage (o_hz_req) in cycle t+2; one
//   step per cycle, no bubble between instructions.
module pip_perm_step
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_scan_en = 1'b0,
    // Issue from the scheduler
    input  logic                   i_iss_valid,
    output logic                   o_iss_ready,
    input  pip_iss_t               i_iss,
    // Scoreboard hazard check
    output pip_hz_req_t            o_hz_req,
    output pip_hz_req_t            o_hz_nxt,
    input  logic                   i_hz_ok,
    // Launch into the launched-step queue
    output logic                   o_launch,
    output pip_perm_step_t         o_step,
    input  logic                   i_rdq_ready,
    // Credits: result queue, old-destination queue, FP reduction buffer
    input  logic                   i_res_avail,
    output logic                   o_res_take,
    input  logic                   i_old_avail,
    output logic                   o_old_take,
    input  logic                   i_fb_avail,
    output logic                   o_fb_take,
    // vcompress packed count: first destination EG its source pass does not complete
    input  logic                   i_cmp_done,
    input  logic           [J_W:0] i_cmp_d,
    // Status
    output logic                   o_idle
);

  // ---------------------------------------------------------------------------------------
  // Instruction queue
  // ---------------------------------------------------------------------------------------
  pip_perm_ins_t       ins_new;
  pip_perm_ins_t       d;  // queue head: the instruction being stepped
  logic                iq_valid;
  logic                iq_pop;
  logic          [1:0] iq_count;
  logic                iq_full;
  logic                iq_empty;

  pip_perm_desc u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_iss_valid),
      .i_iss  (i_iss),
      .o_ins  (ins_new)
  );

  pip_fifo #(
      .DEPTH     (2),
      .T         (pip_perm_ins_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_iq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_iss_valid && o_iss_ready),
      .o_push_ready(o_iss_ready),
      .i_push_data (ins_new),
      .o_pop_valid (iq_valid),
      .i_pop_ready (iq_pop),
      .o_pop_data  (d),
      .o_count     (iq_count),
      .o_full      (iq_full),
      .o_empty     (iq_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Position of the next step: phase, iteration j (destination EG, source EG or mask word),
  // gather source EG c. "fresh": the head's first step is next.
  // ---------------------------------------------------------------------------------------
  logic                   fresh_r;
  pip_perm_ph_e           ph_r;
  logic         [J_W-1:0] j_r;
  logic         [J_W-1:0] c_r;
  pip_perm_ph_e           ph;
  logic         [J_W-1:0] j;
  logic         [J_W-1:0] c;
  logic         [J_W-1:0] j1;  // j + 1
  logic         [J_W-1:0] c_first;
  logic         [J_W-1:0] c_last;
  logic                   is_red;
  logic                   writes_vd;
  logic                   need_main;
  logic                   old_j;  // need_old(j)
  logic                   pre_j;  // need_pre(j)
  logic                   pre2;
  pip_perm_ph_e           ph_next;
  logic         [J_W-1:0] j_next;
  logic         [J_W-1:0] c_next;
  logic                   done_next;  // the step formed now is the last one

  assign ph = fresh_r ? d.ph0 : ph_r;
  assign j = fresh_r ? d.j_lo : j_r;
  assign c = fresh_r ? '0 : c_r;
  assign j1 = j + J_W'(1);
  assign is_red = (d.path == PATH_RED) || (d.path == PATH_FRED);
  assign writes_vd = !((d.op == PERM_CPOP) || (d.op == PERM_FIRST) || (d.op == PERM_MV_XS) ||
                       (d.op == PERM_FMV_FS));
  assign need_main = !(d.gvx && !d.s_valid);
  assign c_first = d.gvx ? d.s_seg : '0;
  assign c_last = d.gvx ? d.s_seg : d.nsrc_m1;
  assign old_j = f_need_old(d, j);
  assign pre_j = f_need_pre(d, j);
  assign pre2 = f_need_pre2(d);

  // Next position (the PERM specification, "Steps").
  always_comb begin
    ph_next   = ph;
    j_next    = j;
    c_next    = c_first;
    done_next = 1'b0;
    case (ph)
      PH_SINGLE, PH_FIN: done_next = 1'b1;
      PH_START: ph_next = f_first_ph(d, j);
      PH_OLD: begin
        if (pre_j) ph_next = PH_PRE;
        else if (pre2) ph_next = PH_PRE2;
        else ph_next = PH_MAIN;
      end
      PH_PRE, PH_PRE2, PH_MAIN: begin
        if ((ph == PH_PRE) && pre2) ph_next = PH_PRE2;
        else if ((ph != PH_MAIN) && need_main) ph_next = PH_MAIN;
        else if ((ph == PH_MAIN) && (d.path == PATH_GATHER) && (c != c_last)) begin
          ph_next = PH_MAIN;
          c_next  = c + J_W'(1);
        end else if (j != d.j_end) begin
          // Next iteration
          ph_next = f_first_ph(d, j1);
          j_next  = j1;
        end else if (d.op == PERM_COMPRESS) begin
          ph_next = PH_TWAIT;
        end else if (is_red) begin
          ph_next = PH_FIN;
        end else begin
          done_next = 1'b1;
        end
      end
      PH_TAIL: begin
        if (j != d.j_hi) begin
          ph_next = PH_TAIL;
          j_next  = j1;
        end else begin
          done_next = 1'b1;
        end
      end
      default: done_next = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Step formation
  // ---------------------------------------------------------------------------------------
  pip_perm_step_t             st;
  logic                       st_chk;  // the step is checked by the scoreboard
  logic                       st_wr_chk;
  pip_word_t                  st_wr_word;
  logic signed    [  C_W-1:0] cs;  // signed source EG of a slide
  logic                       cs_ok;
  logic           [  J_W-1:0] g;  // index EG of a gather
  logic                       g_new;  // a new index EG is read for this destination EG
  logic           [  J_W-1:0] mw;  // mask word of EG j (vcompress, viota)
  logic           [      2:0] rho_n;  // -rho
  logic           [ LC_W-1:0] lc;
  logic           [OFS_W-1:0] epe;
  logic           [OFS_W-1:0] b_lo;
  logic           [OFS_W-1:0] b_hi;
  logic           [OFS_W-1:0] b_ob;
  logic           [OFS_W-1:0] b_zl;
  logic           [OFS_W-1:0] b_mw;  // bits below vl of mask word mw (vcompress MASKW)
  logic                       mword;  // the step's bounds are in bits of a mask word

  assign rho_n = 3'(-d.rho);
  assign cs = $signed(
      {{(C_W - J_W) {1'b0}}, j}
  ) + d.delta - (((ph == PH_START) && (d.path == PATH_SLIDE)) ? C_W'(1) : C_W'(0));
  assign cs_ok = d.src_ok && (cs >= 0) && (cs <= $signed({{(C_W - J_W) {1'b0}}, d.src_hi}));
  assign mw = J_W'(j >> (3 + 32'(d.sew)));

  always_comb begin
    if (ph == PH_PRE2) begin
      g = J_W'({j, 1'b1});
    end else if (!d.rho[2]) begin
      g = J_W'(j << d.rho[1:0]);
    end else begin
      g = J_W'(j >> rho_n);
    end
    g_new = d.rho[2] ? ((j == d.j_lo) || ((j & J_W'((1 << rho_n) - 1)) == '0)) : 1'b1;
  end

  always_comb begin
    case (d.path)
      PATH_SLIDE: lc = LC_SLIDE;
      PATH_GATHER: lc = LC_GATHER;
      PATH_MASK: begin
        case (d.op)
          PERM_MSBF, PERM_MSIF, PERM_MSOF: lc = LC_MSET;
          PERM_CPOP, PERM_FIRST: lc = LC_CPOP;
          PERM_IOTA: lc = LC_IOTA;
          default: lc = LC_SHORT;
        endcase
      end
      default: lc = LC_SHORT;
    endcase
  end

  // Element bounds of EG j at SEW, or bits of mask word j.
  assign mword = (d.op == PERM_CPOP) || (d.op == PERM_FIRST) || (d.op == PERM_MSBF) ||
      (d.op == PERM_MSIF) || (d.op == PERM_MSOF);
  assign epe = mword ? OFS_W'(DLEN) : (OFS_W'(DB) >> d.sew);
  assign b_lo = mword ? f_mbound(d.vstart, j) : f_bound(d.vstart, j, d.sew);
  assign b_hi = mword ? f_mbound(d.vl, j) : f_bound(d.vl, j, d.sew);
  assign b_ob = (d.op == PERM_SLIDEUP) ? f_bound(d.offc, j, d.sew) : '0;
  assign b_zl = (d.op == PERM_SLIDEDOWN) ? f_bound(d.zl, j, d.sew) : epe;
  assign b_mw = f_mbound(d.vl, mw);

  always_comb begin
    st         = '0;
    st.sb_id   = d.sb_id;
    st.path    = d.path;
    st.kind    = K_CMPL;
    st.op      = d.op;
    st.role    = ROLE_VS2;
    st.lc      = lc;
    st.wbase   = d.vd_base;
    st.vj      = j;
    st.jhi     = d.j_hi;
    st.eew     = d.sew;
    st.lo_c    = b_lo;
    st.hi_c    = b_hi;
    st.ob_c    = b_ob;
    st.zl_c    = b_zl;
    st.mask_en = d.mask_en;
    st.vma     = d.vma;
    st.vta     = d.vta;
    st.c       = c;
    st.rot     = d.rot;
    st.xs      = d.xs;
    st.ei16    = (d.op == PERM_RGATHEREI16);
    st.gvx     = d.gvx;
    st.s_valid = d.s_valid;
    st.s_seg   = d.s_seg;
    st.s_sel   = d.s_sel;
    st.vlmax   = d.vlmax;
    st.frm     = d.frm;
    st_chk     = 1'b1;
    st_wr_chk  = writes_vd;
    st_wr_word = d.vd_base + (is_red ? pip_word_t'(0) : pip_word_t'(j));
    case (ph)
      PH_SINGLE: begin
        st.path = PATH_MASK;
        st.lc   = LC_SHORT;
        st.emit = 1'b1;
        st.last = 1'b1;
        if ((d.op == PERM_MV_XS) || (d.op == PERM_FMV_FS)) begin
          st.kind  = K_MV;
          st.rd_en = 1'b1;
          st.word  = d.vs2_base;
        end else begin
          st_chk = 1'b0;
        end
        st_wr_chk = 1'b0;
      end
      PH_START: begin
        if (d.path == PATH_SLIDE) begin
          st.kind  = K_PRIME;
          st.rd_en = cs_ok;
          st.word  = d.vs2_base + pip_word_t'(cs);
        end else begin
          st.kind  = K_VS1;
          st.rd_en = 1'b1;
          st.role  = ROLE_VS1;
          st.word  = d.vs1_base;
        end
      end
      PH_OLD: begin
        st.kind  = K_OLD;
        st.rd_en = 1'b1;
        st.role  = ROLE_VS3;
        st.word  = d.vd_base + pip_word_t'(j);
      end
      PH_PRE, PH_PRE2: begin
        if (d.path == PATH_GATHER) begin
          st.kind    = K_IDX;
          st.rd_en   = !d.gvx && g_new && (g <= d.idx_hi);
          st.role    = ROLE_VS1;
          st.word    = d.vs1_base + pip_word_t'(g);
          st.ipart   = (ph == PH_PRE2) ? 2'd1 : (d.rho[2] ? 2'(j & J_W'((1 << rho_n) - 1)) : 2'd0);
          st.first   = (ph == PH_PRE);
          st.emit    = !need_main;
          st.last    = !need_main && (j == d.j_hi);
          st.use_old = !need_main && old_j;
        end else begin
          st.kind  = K_MASKW;
          st.rd_en = 1'b1;
          st.role  = (d.op == PERM_COMPRESS) ? ROLE_VS1 : ROLE_VS2;
          st.word  = ((d.op == PERM_COMPRESS) ? d.vs1_base : d.vs2_base) + pip_word_t'(mw);
          if (d.op == PERM_COMPRESS) begin
            // Packed count: the bound is in bits of the mask word
            st.first = (j == '0);
            st.hi_c  = b_mw;
          end
        end
      end
      PH_MAIN: begin
        st.first = (j == '0);
        case (d.path)
          PATH_SLIDE: begin
            st.kind = K_SRC;
            if (d.op == PERM_COMPRESS) begin
              st.rd_en = 1'b1;
              st.word  = d.vs2_base + pip_word_t'(j);
              st.maybe = 1'b1;
            end else begin
              st.rd_en = cs_ok;
              st.word = d.vs2_base + pip_word_t'(cs);
              // Without a PRIME step the first SRC starts from a zero held EG.
              st.first = (j == d.j_lo) && !d.prime;
              st.emit = 1'b1;
              st.last = (j == d.j_hi);
              st.use_old = old_j;
              st.ins0 = ((d.op == PERM_SLIDE1UP) || (d.op == PERM_FSLIDE1UP)) && (j == '0);
              st.ins1 = ((d.op == PERM_SLIDE1DOWN) || (d.op == PERM_FSLIDE1DOWN)) && (j == d.j_hi);
            end
          end
          PATH_GATHER: begin
            st.kind    = K_SRC;
            st.rd_en   = 1'b1;
            st.word    = d.vs2_base + pip_word_t'(c);
            st.emit    = (c == c_last);
            st.last    = (c == c_last) && (j == d.j_hi);
            st.use_old = (c == c_last) && old_j;
          end
          PATH_RED, PATH_FRED: begin
            st.kind  = K_SRC;
            st.rd_en = 1'b1;
            st.word  = d.vs2_base + pip_word_t'(j);
          end
          default: begin
            if (d.op == PERM_IOTA) begin
              st.kind = K_IOTA;
              st.last = (j == d.j_hi);
            end else begin
              st.kind  = K_MASKW;
              st.rd_en = 1'b1;
              st.word  = d.vs2_base + pip_word_t'(j);
              st.last  = (j == d.j_end);
            end
            st.emit    = (d.op == PERM_CPOP) || (d.op == PERM_FIRST) ? (j == d.j_end) : 1'b1;
            st.use_old = old_j;
          end
        endcase
      end
      PH_TAIL: begin
        // Tail-undisturbed: the step reads its old destination word itself and the slide
        // path merges it (no old-destination queue entry).
        st.kind  = K_TAIL;
        st.rd_en = !d.vta;
        st.role  = ROLE_VS3;
        st.word  = d.vd_base + pip_word_t'(j);
        st.emit  = 1'b1;
        st.last  = (j == d.j_hi);
      end
      PH_FIN: begin
        st.kind     = K_FIN;
        st.rd_en    = !d.vta;
        st.role     = ROLE_VS3;
        st.word     = d.vd_base;
        st.emit     = 1'b1;
        st.last     = 1'b1;
        st.use_old  = !d.vta;
        st.wait_res = 1'b1;
        st.eew      = d.eew_vd;
        st.vj       = '0;
        st.lo_c     = '0;
        st.hi_c     = OFS_W'(1);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Hazard stage
  // ---------------------------------------------------------------------------------------
  logic           hz_valid_r;
  pip_perm_step_t hz_r;
  logic           hz_chk_r;
  logic           hz_wr_chk_r;
  pip_word_t      hz_wr_word_r;
  logic           hz_load;
  logic           need_res;
  logic           need_old;
  logic           need_fb;

  assign need_res = hz_r.emit || hz_r.maybe;
  assign need_old = hz_r.rd_en && (hz_r.role == ROLE_VS3) && (hz_r.kind != K_TAIL);
  assign need_fb = (hz_r.path == PATH_FRED) && (hz_r.kind == K_SRC);
  assign o_launch = hz_valid_r && (!hz_chk_r || i_hz_ok) && i_rdq_ready &&
      (!need_res || i_res_avail) && (!need_old || i_old_avail) && (!need_fb || i_fb_avail);
  assign o_res_take = o_launch && need_res;
  assign o_old_take = o_launch && need_old;
  assign o_fb_take = o_launch && need_fb;
  assign o_step = hz_r;
  // vcompress tail phase: no step until the packed count is known; then the tail starts at
  // the first destination EG D the source pass did not complete (or one CMPL when it
  // completed all of them), so no word the pass wrote is read back.
  logic         twait;
  logic         cmp_ready_r;
  logic [J_W:0] cmp_d_r;

  assign twait   = !fresh_r && (ph_r == PH_TWAIT);
  assign hz_load = iq_valid && !twait && (!hz_valid_r || o_launch);
  assign iq_pop  = hz_load && done_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hz_valid_r  <= 1'b0;
      fresh_r     <= 1'b1;
      ph_r        <= PH_START;
      j_r         <= '0;
      c_r         <= '0;
      cmp_ready_r <= 1'b0;
    end else begin
      if (hz_load) begin
        hz_valid_r <= 1'b1;
        fresh_r    <= done_next;
        ph_r       <= ph_next;
        j_r        <= j_next;
        c_r        <= c_next;
      end else if (o_launch) begin
        hz_valid_r <= 1'b0;
      end
      if (twait && cmp_ready_r) begin
        if (cmp_d_r > (J_W + 1)'(d.j_hi)) begin
          ph_r <= PH_SINGLE;
        end else begin
          ph_r <= PH_TAIL;
          j_r  <= J_W'(cmp_d_r);
        end
      end
      if (i_cmp_done) cmp_ready_r <= 1'b1;
      else if (twait) cmp_ready_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmp_done) cmp_d_r <= i_cmp_d;
  end

  logic hz_clk;

  pip_icg u_icg_hz (
      .i_clk    (i_clk),
      .i_en     (hz_load),
      .i_test_en(i_scan_en),
      .o_clk    (hz_clk)
  );

  always_ff @(posedge hz_clk) begin
    hz_r         <= st;
    hz_chk_r     <= st_chk;
    hz_wr_chk_r  <= st_wr_chk;
    hz_wr_word_r <= st_wr_word;
  end

  always_comb begin
    o_hz_req          = '0;
    o_hz_req.valid    = hz_valid_r && hz_chk_r;
    o_hz_req.sb_id    = hz_r.sb_id;
    o_hz_req.wr_valid = hz_wr_chk_r;
    o_hz_req.wr_word  = hz_wr_word_r;
    if (hz_r.rd_en) begin
      o_hz_req.rd_valid[hz_r.role] = 1'b1;
      o_hz_req.rd_word[hz_r.role]  = hz_r.word;
    end
  end

  // Look-ahead request (the PERM specification, "Hazards"): the input of the hazard-stage
  // registers. The step fields come from registers through the step formation; only the select
  // depends on i_hz_ok, through the launch.
  pip_hz_req_t st_req;

  always_comb begin
    st_req          = '0;
    st_req.valid    = st_chk;
    st_req.sb_id    = st.sb_id;
    st_req.wr_valid = st_wr_chk;
    st_req.wr_word  = st_wr_word;
    if (st.rd_en) begin
      st_req.rd_valid[st.role] = 1'b1;
      st_req.rd_word[st.role]  = st.word;
    end
  end

  always_comb begin
    if (hz_load) begin
      o_hz_nxt = st_req;
    end else if (o_launch) begin
      o_hz_nxt = '0;
    end else begin
      o_hz_nxt = o_hz_req;
    end
  end

  assign o_idle = iq_empty && !hz_valid_r;

  logic unused;
  assign unused = ^{iq_count, iq_full};

`ifndef SYNTHESIS
  a_iss_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    i_iss_valid |-> (i_iss.dec.unit == UNIT_PERM))
  else $error("pip_perm_step: issued instruction is not a PERM instruction");
  a_hz_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    o_hz_req.valid && !o_launch |=> o_hz_req.valid && $stable(
      o_hz_req
  ))
  else $error("pip_perm_step: hazard request changed before launch");
  a_hz_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $past(
      i_rst_n
  ) |-> (o_hz_req.valid == $past(
      o_hz_nxt.valid
  )) && (!o_hz_req.valid || o_hz_req == $past(
      o_hz_nxt
  )))
  else $error("pip_perm_step: hazard request differs from the look-ahead request of last cycle");
  a_fresh_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !fresh_r |-> iq_valid)
  else $error("pip_perm_step: stepping position without an instruction");
  a_cmp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_cmp_done |-> !cmp_ready_r)
  else $error("pip_perm_step: packed count reported twice");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {hz_valid_r, fresh_r, iq_valid, o_launch, cmp_ready_r}
  ))
  else $error("pip_perm_step: control unknown");
`endif

endmodule : pip_perm_step
