// pip_seq_ctrl: instruction queue, micro-op stepping, hazard stage and launch of the arithmetic
// sequencer (the sequencer specification, sections "Pipeline and timing" and "Hazard stage").
// Issue: i_iss_valid/o_iss_ready (registered: a free entry in the 2-entry instruction queue);
//   the descriptor (pip_seq_desc) is visible at the queue head in the next cycle.
// Stepping: one micro-op per cycle from the head into the hazard-stage register; the last
//   micro-op of an instruction pops it, and the next instruction's first micro-op follows in
//   the next cycle.
// Hazard stage: o_hz_req from the register, o_hz_nxt the request of the next cycle (the
//   register's input: the next micro-op when this one launches or the stage is empty, else
//   this one), so that the scoreboard answers from a register; with i_hz_ok (same cycle), a
//   credit in every stream the micro-op reads (i_opq_avail) and a free micro-op queue entry,
//   the micro-op launches: o_opq_push per role, and its execution descriptor with its elements'
//   v0 bits enters the micro-op queue (pop side o_uop_valid/i_uop_pop/o_uop, next cycle).
module pip_seq_ctrl
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
#(
    parameter int unsigned CH         = 0,
    parameter int unsigned UOPQ_DEPTH = VRF_RD_LAT + 4
) (
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_scan_en = 1'b0,
    // Issue from the scheduler
    input  logic                      i_iss_valid,
    output logic                      o_iss_ready,
    input  pip_iss_t                  i_iss,
    // Scoreboard hazard check
    output pip_hz_req_t               o_hz_req,
    output pip_hz_req_t               o_hz_nxt,
    input  logic                      i_hz_ok,
    // Operand streams (index = role)
    input  logic         [NROLES-1:0] i_opq_avail,
    output logic         [NROLES-1:0] o_opq_push,
    output pip_sbid_t                 o_opq_sb_id,
    output pip_word_t                 o_opq_word      [NROLES],
    // Flop copy of v0
    input  logic         [  VLEN-1:0] i_v0,
    // Micro-op queue, pop side
    output logic                      o_uop_valid,
    input  logic                      i_uop_pop,
    output pip_seq_exe_t              o_uop,
    // Status: instruction queue, hazard stage and micro-op queue empty
    output logic                      o_idle
);

  localparam int unsigned INSQ_DEPTH = 2;
  localparam int unsigned INSQ_CNT_W = $clog2(INSQ_DEPTH + 1);
  localparam int unsigned UOPQ_CNT_W = $clog2(UOPQ_DEPTH + 1);

  if (UOPQ_DEPTH < 2) begin : gen_depth_check
    $error("pip_seq_ctrl: UOPQ_DEPTH must be at least 2");
  end

  pip_seq_ins_t                                   ins_new;
  pip_seq_ins_t                                   head;
  logic                                           head_valid;
  logic                                           ins_push;
  logic                                           ins_pop;
  logic          [INSQ_CNT_W-1:0]                 insq_count;
  logic                                           insq_full;
  logic                                           insq_empty;
  logic          [   UOP_K_W-1:0]                 k_r;
  logic          [   UOP_K_W-1:0]                 k_cur;
  logic                                           fresh_r;
  pip_seq_step_t                                  step;
  logic          [   UOP_K_W-1:0]                 m2;
  logic          [   UOP_K_W-1:0]                 md;
  logic          [   UOP_K_W-1:0]                 dw;
  logic                                           dw_first;
  logic                                           dw_last;
  logic                                           need3;
  logic                                           live_head;
  logic                                           s_valid_r;
  pip_seq_ins_t                                   s_ins_r;
  pip_seq_step_t                                  s_step_r;
  logic                                           s_adv;
  logic                                           load;
  logic                                           live;
  logic                                           hz_pass;
  logic          [    NROLES-1:0]                 rd_now;
  logic                                           cred_ok;
  logic                                           launch;
  // v0 bits of the micro-op's elements at each micro-op width, and at its own: the only
  // element information in the micro-op queue (the status is derived at the alignment stage).
  logic          [           3:0][DLEN_BYTES-1:0] v0_eew;
  logic          [DLEN_BYTES-1:0]                 el_v0;
  pip_seq_exe_t                                   exe;
  logic                                           uopq_ready;
  logic          [UOPQ_CNT_W-1:0]                 uopq_count;
  logic                                           uopq_full;
  logic                                           uopq_empty;
  logic                                           unused_status;

  // ---------------------------------------------------------------------------------------
  // Instruction queue
  // ---------------------------------------------------------------------------------------
  pip_seq_desc #(
      .CH(CH)
  ) u_desc (
      .i_iss(i_iss),
      .o_ins(ins_new)
  );

  assign ins_push = i_iss_valid && o_iss_ready;

  pip_fifo #(
      .DEPTH       (INSQ_DEPTH),
      .T           (pip_seq_ins_t),
      .FALL_THROUGH(1'b0),
      .CHECK_PUSH  (1'b0),
      .CHECK_POP   (1'b1)
  ) u_insq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_iss_valid),
      .o_push_ready(o_iss_ready),
      .i_push_data (ins_new),
      .o_pop_valid (head_valid),
      .i_pop_ready (ins_pop),
      .o_pop_data  (head),
      .o_count     (insq_count),
      .o_full      (insq_full),
      .o_empty     (insq_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Stepping: micro-op k of the head instruction
  // ---------------------------------------------------------------------------------------
  assign k_cur = fresh_r ? head.k_lo : k_r;
  assign live_head = !head.empty;
  assign m2 = ~({UOP_K_W{1'b1}} << head.r2);
  assign md = (head.dsh >= 3'(UOP_K_W)) ? '1 : ~({UOP_K_W{1'b1}} << head.dsh);
  assign dw = (head.dsh >= 3'(UOP_K_W)) ? '0 : (k_cur >> head.dsh);
  assign dw_first = (dw == head.dw_lo);
  assign dw_last = (dw == head.dw_hi);
  assign need3     = head.rd3 || head.old_all || (dw_first && head.old_first) ||
                     (dw_last && head.old_last);

  always_comb begin
    step            = '0;
    step.k          = k_cur;
    step.first      = (k_cur == head.k_lo);
    step.last       = head.empty || (k_cur == head.k_hi);
    step.seg        = k_cur & md;
    step.word_first = step.first || ((k_cur & md) == '0);
    step.emit       = step.last || ((k_cur & md) == md);
    // vs2: a word shared by 2^r2 micro-ops is read by the first and popped by the last.
    step.q2         = k_cur[2:0] & m2[2:0];
    step.rd2_now    = live_head && head.rd2 && (step.first || ((k_cur & m2) == '0));
    step.use2       = live_head && head.rd2;
    step.pop2       = step.use2 && (step.last || ((k_cur & m2) == m2));
    // vs1: shared by two micro-ops when r1 is set.
    step.q1         = head.r1 && k_cur[0];
    step.rd1_now    = live_head && head.rd1 && (step.first || !step.q1);
    step.use1       = live_head && head.rd1;
    step.pop1       = step.use1 && (step.last || !head.r1 || k_cur[0]);
    // vd: read with the first micro-op of a destination word that needs it, used by the
    // emitting one.
    step.rd3_now    = live_head && need3 && step.word_first;
    step.use3       = live_head && need3 && step.emit;
    step.w2         = head.vs2_base + (pip_word_t'(k_cur) >> head.r2);
    step.w1         = head.vs1_base + (pip_word_t'(k_cur) >> head.r1);
    step.wd         = head.vd_base + pip_word_t'(dw);
    step.ebase      = pip_vl_t'(k_cur) << head.epe_l2;
    step.lo_c       = step.first ? head.lo_first : '0;
    step.hi_c       = step.last ? head.hi_last : (OFS_W'(1) << head.epe_l2);
  end

  // ---------------------------------------------------------------------------------------
  // Hazard stage register
  // ---------------------------------------------------------------------------------------
  assign s_adv   = !s_valid_r || launch;
  assign load    = s_adv && head_valid;
  assign ins_pop = load && step.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
      k_r       <= '0;
      fresh_r   <= 1'b1;
    end else begin
      if (s_adv) begin
        s_valid_r <= head_valid;
      end
      if (load) begin
        k_r     <= k_cur + 1'b1;
        fresh_r <= step.last;
      end
    end
  end

  // The descriptor is loaded with an instruction's first micro-op and kept for the others.
  logic ins_clk;

  pip_icg u_icg_ins (
      .i_clk    (i_clk),
      .i_en     (load && fresh_r),
      .i_test_en(i_scan_en),
      .o_clk    (ins_clk)
  );

  always_ff @(posedge ins_clk) begin
    s_ins_r <= head;
  end

  logic step_clk;

  pip_icg u_icg_step (
      .i_clk    (i_clk),
      .i_en     (load),
      .i_test_en(i_scan_en),
      .o_clk    (step_clk)
  );

  always_ff @(posedge step_clk) begin
    s_step_r <= step;
  end

  // ---------------------------------------------------------------------------------------
  // Hazard check and launch
  // ---------------------------------------------------------------------------------------
  assign live    = s_valid_r && !s_ins_r.empty;
  assign hz_pass = !live || i_hz_ok;
  assign rd_now  = {s_step_r.rd3_now, s_step_r.rd1_now, s_step_r.rd2_now};
  assign cred_ok = &(~rd_now | i_opq_avail);
  assign launch  = s_valid_r && hz_pass && cred_ok && uopq_ready;

  always_comb begin
    o_hz_req                   = '0;
    o_hz_req.valid             = live;
    o_hz_req.sb_id             = s_ins_r.sb_id;
    o_hz_req.rd_valid          = live ? rd_now : '0;
    o_hz_req.rd_word[ROLE_VS2] = s_step_r.w2;
    o_hz_req.rd_word[ROLE_VS1] = s_step_r.w1;
    o_hz_req.rd_word[ROLE_VS3] = s_step_r.wd;
    o_hz_req.wr_valid          = live;
    o_hz_req.wr_word           = s_step_r.wd;
  end

  // Look-ahead request: what the hazard-stage register holds in the next cycle. The step and
  // the queue head come from registers; only the select depends on i_hz_ok (through load).
  logic                   s_valid_nxt;
  logic                   ins_from_head;  // the descriptor register loads the head
  pip_sbid_t              sb_nxt;
  logic                   empty_nxt;
  logic                   live_nxt;
  logic      [NROLES-1:0] rd_now_nxt;
  pip_word_t              w2_nxt;
  pip_word_t              w1_nxt;
  pip_word_t              wd_nxt;

  assign s_valid_nxt   = s_adv ? head_valid : s_valid_r;
  assign ins_from_head = load && fresh_r;
  assign sb_nxt        = ins_from_head ? head.sb_id : s_ins_r.sb_id;
  assign empty_nxt     = ins_from_head ? head.empty : s_ins_r.empty;
  assign live_nxt      = s_valid_nxt && !empty_nxt;
  assign rd_now_nxt    = load ? {step.rd3_now, step.rd1_now, step.rd2_now} : rd_now;
  assign w2_nxt        = load ? step.w2 : s_step_r.w2;
  assign w1_nxt        = load ? step.w1 : s_step_r.w1;
  assign wd_nxt        = load ? step.wd : s_step_r.wd;

  always_comb begin
    o_hz_nxt                   = '0;
    o_hz_nxt.valid             = live_nxt;
    o_hz_nxt.sb_id             = sb_nxt;
    o_hz_nxt.rd_valid          = live_nxt ? rd_now_nxt : '0;
    o_hz_nxt.rd_word[ROLE_VS2] = w2_nxt;
    o_hz_nxt.rd_word[ROLE_VS1] = w1_nxt;
    o_hz_nxt.rd_word[ROLE_VS3] = wd_nxt;
    o_hz_nxt.wr_valid          = live_nxt;
    o_hz_nxt.wr_word           = wd_nxt;
  end

  assign o_opq_push           = {NROLES{launch}} & rd_now;
  assign o_opq_sb_id          = s_ins_r.sb_id;
  assign o_opq_word[ROLE_VS2] = s_step_r.w2;
  assign o_opq_word[ROLE_VS1] = s_step_r.w1;
  assign o_opq_word[ROLE_VS3] = s_step_r.wd;

  // v0 bits of the micro-op's elements, [k*EPE +: EPE] at the micro-op width (EPE =
  // DLEN_BYTES >> eew), sampled at launch; the element status follows at the alignment stage.
  for (genvar s = 0; s < 4; s++) begin : gen_v0
    localparam int unsigned EPE = DLEN_BYTES >> s;
    logic [VLEN/EPE-1:0][EPE-1:0] view;
    assign view = i_v0;
    if (s == 0) begin : gen_full
      assign v0_eew[s] = view[s_step_r.k];
    end else begin : gen_part
      assign v0_eew[s] = {{(DLEN_BYTES - EPE) {1'b0}}, view[s_step_r.k]};
    end
  end
  assign el_v0 = v0_eew[s_ins_r.eew];

  always_comb begin
    exe            = '0;
    exe.sb_id      = s_ins_r.sb_id;
    exe.op         = s_ins_r.op;
    exe.mode       = s_ins_r.mode;
    exe.empty      = s_ins_r.empty;
    exe.eew        = s_ins_r.eew;
    exe.r2         = s_ins_r.r2;
    exe.q2         = s_step_r.q2;
    exe.r1         = s_ins_r.r1;
    exe.q1         = s_step_r.q1;
    exe.b_scalar   = s_ins_r.b_scalar;
    exe.scalar     = s_ins_r.scalar;
    exe.use2       = s_step_r.use2;
    exe.pop2       = s_step_r.pop2;
    exe.use1       = s_step_r.use1;
    exe.pop1       = s_step_r.pop1;
    exe.use3       = s_step_r.use3;
    exe.emit       = s_step_r.emit;
    exe.last       = s_step_r.last;
    exe.word_first = s_step_r.word_first;
    exe.wd         = s_step_r.wd;
    exe.seg        = s_step_r.seg;
    exe.ebase      = s_step_r.ebase;
    exe.el_v0      = el_v0;
    exe.mask_en    = s_ins_r.mask_en;
    exe.ebit_mode  = s_ins_r.ebit_mode;
    exe.vma        = s_ins_r.vma;
    exe.lo_c       = s_step_r.lo_c;
    exe.hi_c       = s_step_r.hi_c;
    exe.vta        = s_ins_r.vta;
    exe.vxrm       = s_ins_r.vxrm;
    exe.frm        = s_ins_r.frm;
  end

  pip_fifo #(
      .DEPTH       (UOPQ_DEPTH),
      .T           (pip_seq_exe_t),
      .FALL_THROUGH(1'b0),
      .CHECK_PUSH  (1'b1),
      .CHECK_POP   (1'b1)
  ) u_uopq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(launch),
      .o_push_ready(uopq_ready),
      .i_push_data (exe),
      .o_pop_valid (o_uop_valid),
      .i_pop_ready (i_uop_pop),
      .o_pop_data  (o_uop),
      .o_count     (uopq_count),
      .o_full      (uopq_full),
      .o_empty     (uopq_empty)
  );

  assign o_idle        = insq_empty && !s_valid_r && uopq_empty;
  // Queue status the handshakes already cover; ins_push is read by the assertions only.
  assign unused_status = ^{insq_count, insq_full, uopq_count, uopq_full, ins_push};

  // Descriptor and step fields that only the stepping logic needs (it reads them from the
  // queue head); synthesis removes their copies in the hazard-stage register.
  logic unused_s;
  assign unused_s = ^{s_ins_r.epe_l2, s_ins_r.dsh, s_ins_r.rd2, s_ins_r.rd1, s_ins_r.rd3,
                      s_ins_r.old_all, s_ins_r.old_first, s_ins_r.old_last, s_ins_r.k_lo,
                      s_ins_r.k_hi, s_ins_r.dw_lo, s_ins_r.dw_hi, s_ins_r.vs2_base,
                      s_ins_r.vs1_base, s_ins_r.vd_base, s_ins_r.lo_first, s_ins_r.hi_last,
                      s_step_r.first};

`ifndef SYNTHESIS
  a_hz_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    o_hz_req.valid && !launch |=> o_hz_req.valid && $stable(
      o_hz_req
  ))
  else $error("pip_seq_ctrl: hazard request changed before its launch");
  a_hz_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $past(
      i_rst_n
  ) |-> (o_hz_req == $past(
      o_hz_nxt
  )))
  else $error("pip_seq_ctrl: hazard request differs from last cycle's look-ahead request");
  a_issue_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    ins_push |-> (i_iss.dec.unit == pip_unit_e'(CH)))
  else $error("pip_seq_ctrl: instruction issued to the wrong channel");
  a_launch_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (o_opq_push & ~i_opq_avail) == '0)
  else $error("pip_seq_ctrl: read launched without a stream credit");
  a_k_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    load && !head.empty |-> (k_cur <= head.k_hi))
  else $error("pip_seq_ctrl: micro-op index past the body");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_iss_valid, i_hz_ok, i_opq_avail, i_uop_pop}
  ))
  else $error("pip_seq_ctrl: control input unknown");
`endif

endmodule
