// pip_div_seq: element sequencer of the divide / square-root unit: request registers of the
// vector and scalar ports, element admission, result words, flags and responses.
// Vector port: i_req is taken whenever i_req.valid (the channel sends none while o_busy).
//   o_busy is a flop, high from the cycle after the request until the cycle after
//   i_rsp_ack. The response (o_rsp_valid, o_rsp) is a flop, held until i_rsp_ack, and comes
//   RSP_MIN_LAT cycles after the request at the earliest (also without an active element).
// Scalar port: i_sreq_valid/o_sreq_ready (a flop: one scalar operation at a time, from the
//   handshake until its response is taken), o_srsp_valid/i_srsp_ready (flop outputs).
// Admission: one element per cycle when i_admit_ok. A pending scalar element goes first;
//   otherwise the lowest active vector element not yet admitted. A scalar operation thus
//   runs between two elements of a vector micro-op, which resumes with its next element.
// Results: i_res_valid writes the element into the vector or scalar result word; vector
//   flags are ORed per micro-op, scalar flags belong to the scalar response only.
// Reset clears the control flags and counters; request and result words load on clock gates
//   (pip_icg, opened by i_scan_en) enabled by their load condition.
module pip_div_seq
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_div_pkg::*;
(
    // Clock and reset
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_scan_en,
    // Vector port (ARITH1 micro-op of this lane)
    input  pip_fu_req_t   i_req,
    output logic          o_busy,
    output logic          o_rsp_valid,
    output pip_fu_rsp_t   o_rsp,
    input  logic          i_rsp_ack,
    // Scalar port (lane 0 only)
    input  logic          i_sreq_valid,
    output logic          o_sreq_ready,
    input  pip_fu_req_t   i_sreq,
    output logic          o_srsp_valid,
    input  logic          i_srsp_ready,
    output pip_fu_rsp_t   o_srsp,
    // Element admission to the unpack stages
    input  logic          i_admit_ok,
    output logic          o_elem_valid,
    output pip_div_elem_t o_elem,
    // Element results from the rounding stage
    input  logic          i_res_valid,
    input  pip_div_res_t  i_res
);

  // Minimum cycles from a vector request to its response (shared cluster specification,
  // "Divider and ARITH1 control": the divider answers after the 3-cycle multiplier).
  localparam int unsigned RSP_MIN_LAT = 4;
  localparam int unsigned LAT_W = 2;
  // The response flop is set at the end of cycle t + RSP_MIN_LAT - 1; the latency counter
  // is 0 in cycle t + 1.
  localparam logic [LAT_W-1:0] LAT_LAST = LAT_W'(RSP_MIN_LAT - 2);
  localparam int unsigned INFL_W = 3;  // vector elements in flight: at most 4 stages

  if (RSP_MIN_LAT < 2 || RSP_MIN_LAT - 2 >= 2 ** LAT_W) begin : gen_lat_check
    $error("pip_div_seq: RSP_MIN_LAT must be in 2 .. %0d", 2 ** LAT_W + 1);
  end

  // ---------------------------------------------------------------------------------------
  // Vector request registers and control
  // ---------------------------------------------------------------------------------------
  logic         [         6:0] v_op_r;
  logic         [         1:0] v_sew_r;
  logic         [         2:0] v_frm_r;
  logic         [    DV_W-1:0] v_a_r;
  logic         [    DV_W-1:0] v_b_r;
  logic         [EL_SLOTS-1:0] v_pend_r;  // active elements not yet admitted
  logic         [EL_SLOTS-1:0] v_pend_nxt;
  logic                        busy_r;
  logic                        busy_nxt;
  logic                        rsp_valid_r;
  logic                        rsp_valid_nxt;
  logic         [   LAT_W-1:0] lat_r;
  logic         [   LAT_W-1:0] lat_nxt;
  logic         [  INFL_W-1:0] v_infl_r;  // vector elements admitted and not yet written
  logic         [  INFL_W-1:0] v_infl_nxt;
  logic         [    DV_W-1:0] v_res_r;
  logic         [    DV_W-1:0] v_res_nxt;
  logic         [         4:0] v_flags_r;
  logic         [         4:0] v_flags_nxt;
  logic                        v_res_en;
  logic                        v_done;

  // Scalar request registers and control
  logic         [         6:0] s_op_r;
  logic         [         1:0] s_sew_r;
  logic         [         2:0] s_frm_r;
  logic         [    DV_W-1:0] s_a_r;
  logic         [    DV_W-1:0] s_b_r;
  logic         [  EIDX_W-1:0] s_idx_r;
  logic                        s_busy_r;  // accepted, response not yet taken
  logic                        s_busy_nxt;
  logic                        s_pend_r;  // accepted, not yet admitted
  logic                        s_pend_nxt;
  logic                        s_rsp_valid_r;
  logic                        s_rsp_valid_nxt;
  logic         [    DV_W-1:0] s_res_r;
  logic         [         4:0] s_flags_r;
  logic                        s_fire;
  logic                        s_rsp_fire;

  // Admission and results
  logic                        admit;
  logic                        admit_s;  // the admitted element is the scalar one
  logic                        admit_v;
  logic                        res_s;
  logic                        res_v;
  logic         [         6:0] e_op;
  logic         [         1:0] e_sew;
  logic         [         2:0] e_frm;
  logic         [    DV_W-1:0] e_a;
  logic         [    DV_W-1:0] e_b;
  logic         [  EIDX_W-1:0] e_idx;
  logic         [    DV_W-1:0] e_xa;
  logic         [    DV_W-1:0] e_xb;
  pip_div_ctx_t                e_ctx;

  assign s_fire     = i_sreq_valid && !s_busy_r;
  assign s_rsp_fire = s_rsp_valid_r && i_srsp_ready;
  assign admit      = i_admit_ok && (s_pend_r || (v_pend_r != '0));
  assign admit_s    = admit && s_pend_r;
  assign admit_v    = admit && !s_pend_r;
  assign res_s      = i_res_valid && i_res.ctx.scalar;
  assign res_v      = i_res_valid && !i_res.ctx.scalar;

  // ---------------------------------------------------------------------------------------
  // Element formation: source, element extraction, operation decode
  // ---------------------------------------------------------------------------------------
  always_comb begin
    e_op  = s_pend_r ? s_op_r : v_op_r;
    e_sew = s_pend_r ? s_sew_r : v_sew_r;
    e_frm = s_pend_r ? s_frm_r : v_frm_r;
    e_a   = s_pend_r ? s_a_r : v_a_r;
    e_b   = s_pend_r ? s_b_r : v_b_r;
    e_idx = s_pend_r ? s_idx_r : f_first(v_pend_r);
  end

  assign e_xa = f_elem_get(e_a, e_sew, e_idx);
  assign e_xb = f_elem_get(e_b, e_sew, e_idx);

  always_comb begin
    e_ctx.scalar = s_pend_r;
    e_ctx.idx    = e_idx;
    e_ctx.sew    = e_sew;
    e_ctx.kind   = DK_INT;
    e_ctx.rem    = 1'b0;
    e_ctx.sgn    = 1'b0;
    e_ctx.rm     = e_frm;
    case (pip_mul_op_e'(e_op))
      MUL_DIV: e_ctx.sgn = 1'b1;
      MUL_REM: begin
        e_ctx.sgn = 1'b1;
        e_ctx.rem = 1'b1;
      end
      MUL_REMU: e_ctx.rem = 1'b1;
      MUL_FDIV, MUL_FRDIV: e_ctx.kind = DK_FDIV;
      MUL_FSQRT: e_ctx.kind = DK_FSQRT;
      default: ;
    endcase
  end

  // MUL_FRDIV computes b / a: the operands swap roles.
  always_comb begin
    o_elem.ctx = e_ctx;
    if (pip_mul_op_e'(e_op) == MUL_FRDIV) begin
      o_elem.x = e_xb;
      o_elem.y = e_xa;
    end else begin
      o_elem.x = e_xa;
      o_elem.y = e_xb;
    end
  end

  assign o_elem_valid = admit;

  // ---------------------------------------------------------------------------------------
  // Vector control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    v_pend_nxt = v_pend_r;
    if (i_req.valid) begin
      v_pend_nxt = i_req.eact & f_slots(i_req.sew);
    end else if (admit_v) begin
      v_pend_nxt[e_idx] = 1'b0;
    end
  end

  assign v_infl_nxt = v_infl_r + INFL_W'(admit_v) - INFL_W'(res_v);

  always_comb begin
    lat_nxt = lat_r;
    if (i_req.valid) begin
      lat_nxt = '0;
    end else if (busy_r && lat_r != LAT_LAST) begin
      lat_nxt = lat_r + LAT_W'(1);
    end
  end

  // The micro-op is done when every active element is admitted and written; the last write
  // and the response flop share a clock edge.
  assign v_done = busy_r && !rsp_valid_r && (v_pend_r == '0) && (v_infl_nxt == '0) &&
      (lat_r == LAT_LAST);

  always_comb begin
    busy_nxt      = busy_r;
    rsp_valid_nxt = rsp_valid_r;
    if (i_req.valid) begin
      busy_nxt = 1'b1;
    end else if (i_rsp_ack) begin
      busy_nxt      = 1'b0;
      rsp_valid_nxt = 1'b0;
    end else if (v_done) begin
      rsp_valid_nxt = 1'b1;
    end
  end

  // Result word and flags: cleared by the request, written per element.
  always_comb begin
    v_res_en    = i_req.valid || res_v;
    v_res_nxt   = f_elem_put(v_res_r, i_res.value, i_res.ctx.sew, i_res.ctx.idx);
    v_flags_nxt = v_flags_r | i_res.fflags;
    if (i_req.valid) begin
      v_res_nxt   = '0;
      v_flags_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scalar control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    s_busy_nxt      = s_busy_r;
    s_pend_nxt      = s_pend_r;
    s_rsp_valid_nxt = s_rsp_valid_r;
    if (s_fire) begin
      s_busy_nxt = 1'b1;
      s_pend_nxt = 1'b1;
    end
    if (admit_s) begin
      s_pend_nxt = 1'b0;
    end
    if (res_s) begin
      s_rsp_valid_nxt = 1'b1;
    end
    if (s_rsp_fire) begin
      s_busy_nxt      = 1'b0;
      s_rsp_valid_nxt = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_pend_r      <= '0;
      busy_r        <= 1'b0;
      rsp_valid_r   <= 1'b0;
      lat_r         <= '0;
      v_infl_r      <= '0;
      s_busy_r      <= 1'b0;
      s_pend_r      <= 1'b0;
      s_rsp_valid_r <= 1'b0;
    end else begin
      v_pend_r      <= v_pend_nxt;
      busy_r        <= busy_nxt;
      rsp_valid_r   <= rsp_valid_nxt;
      lat_r         <= lat_nxt;
      v_infl_r      <= v_infl_nxt;
      s_busy_r      <= s_busy_nxt;
      s_pend_r      <= s_pend_nxt;
      s_rsp_valid_r <= s_rsp_valid_nxt;
    end
  end

  logic v_req_clk;

  pip_icg u_icg_v_req (
      .i_clk    (i_clk),
      .i_en     (i_req.valid),
      .i_test_en(i_scan_en),
      .o_clk    (v_req_clk)
  );

  always_ff @(posedge v_req_clk) begin
    v_op_r  <= i_req.op;
    v_sew_r <= i_req.sew;
    v_frm_r <= i_req.frm;
    v_a_r   <= i_req.a;
    v_b_r   <= i_req.b;
  end

  logic v_res_clk;

  pip_icg u_icg_v_res (
      .i_clk    (i_clk),
      .i_en     (v_res_en),
      .i_test_en(i_scan_en),
      .o_clk    (v_res_clk)
  );

  always_ff @(posedge v_res_clk) begin
    v_res_r   <= v_res_nxt;
    v_flags_r <= v_flags_nxt;
  end

  logic s_req_clk;

  pip_icg u_icg_s_req (
      .i_clk    (i_clk),
      .i_en     (s_fire),
      .i_test_en(i_scan_en),
      .o_clk    (s_req_clk)
  );

  always_ff @(posedge s_req_clk) begin
    s_op_r  <= i_sreq.op;
    s_sew_r <= i_sreq.sew;
    s_frm_r <= i_sreq.frm;
    s_a_r   <= i_sreq.a;
    s_b_r   <= i_sreq.b;
    s_idx_r <= f_first(i_sreq.eact & f_slots(i_sreq.sew));
  end

  logic s_res_clk;

  pip_icg u_icg_s_res (
      .i_clk    (i_clk),
      .i_en     (res_s),
      .i_test_en(i_scan_en),
      .o_clk    (s_res_clk)
  );

  always_ff @(posedge s_res_clk) begin
    s_res_r   <= f_elem_put('0, i_res.value, i_res.ctx.sew, i_res.ctx.idx);
    s_flags_r <= i_res.fflags;
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_busy       = busy_r;
  assign o_rsp_valid  = rsp_valid_r;
  assign o_sreq_ready = !s_busy_r;
  assign o_srsp_valid = s_rsp_valid_r;

  always_comb begin
    o_rsp         = '0;
    o_rsp.valid   = rsp_valid_r;
    o_rsp.data    = v_res_r;
    o_rsp.fflags  = v_flags_r;
    o_srsp        = '0;
    o_srsp.valid  = s_rsp_valid_r;
    o_srsp.data   = s_res_r;
    o_srsp.fflags = s_flags_r;
  end

  // Request fields the divider does not use (single-width operations, no mask or vxrm).
  logic unused_req;
  assign unused_req = ^{i_req.a_ext, i_req.b_ext, i_req.c, i_req.ebit, i_req.ebase,
                        i_req.vxrm, i_sreq.valid, i_sreq.a_ext, i_sreq.b_ext, i_sreq.c,
                        i_sreq.ebit, i_sreq.ebase, i_sreq.vxrm};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic f_op_ok(input logic [6:0] op, input logic [1:0] sew,
                                   input logic [2:0] frm);
    logic ok;
    case (pip_mul_op_e'(op))
      MUL_DIV, MUL_DIVU, MUL_REM, MUL_REMU: ok = 1'b1;
      MUL_FDIV, MUL_FRDIV, MUL_FSQRT: ok = (sew >= 2'd2) && (frm <= RM_RMM);
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  a_no_req_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_req.valid |-> !busy_r)
  else $error("pip_div_seq: vector request while busy");
  a_req_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_req.valid |-> f_op_ok(
      i_req.op, i_req.sew, i_req.frm
  ))
  else $error("pip_div_seq: vector request with an operation the divider does not execute");
  a_ack_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_rsp_ack |-> rsp_valid_r)
  else $error("pip_div_seq: acknowledge without a held response");
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (rsp_valid_r && !i_rsp_ack) |=> (rsp_valid_r && $stable(
      o_rsp
  )))
  else $error("pip_div_seq: vector response dropped or changed before acknowledge");
  a_rsp_min_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $rose(
      rsp_valid_r
  ) |-> !$past(
      i_req.valid, 1
  ) && !$past(
      i_req.valid, 2
  ) && !$past(
      i_req.valid, 3
  ))
  else $error("pip_div_seq: vector response earlier than RSP_MIN_LAT cycles");
  a_sreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (i_sreq_valid && !o_sreq_ready) |=> (i_sreq_valid && $stable(
      i_sreq
  )))
  else $error("pip_div_seq: scalar request dropped or changed while not ready");
  a_sreq_one_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_sreq_valid |-> $onehot(
      i_sreq.eact & f_slots(i_sreq.sew)
  ))
  else $error("pip_div_seq: scalar request without exactly one active element");
  a_sreq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_sreq_valid |-> f_op_ok(
      i_sreq.op, i_sreq.sew, i_sreq.frm
  ))
  else $error("pip_div_seq: scalar request with an operation the divider does not execute");
  a_srsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (s_rsp_valid_r && !i_srsp_ready) |=> (s_rsp_valid_r && $stable(
      o_srsp
  )))
  else $error("pip_div_seq: scalar response dropped or changed while not ready");
  a_res_v_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    res_v |-> busy_r && !rsp_valid_r && (v_infl_r != '0))
  else $error("pip_div_seq: vector element result without an element in flight");
  a_res_s_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    res_s |-> s_busy_r && !s_pend_r && !s_rsp_valid_r)
  else $error("pip_div_seq: scalar element result without a scalar operation in flight");
  a_infl_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) v_infl_r <= INFL_W'(4))
  else $error("pip_div_seq: more vector elements in flight than pipeline stages");
  a_pend_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    ((v_pend_r != '0) || (v_infl_r != '0)) |-> busy_r && !rsp_valid_r)
  else $error("pip_div_seq: vector elements outstanding outside a micro-op");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_req.valid, i_rsp_ack, i_sreq_valid, i_srsp_ready, i_admit_ok, i_res_valid}
  ))
  else $error("pip_div_seq: control input unknown");
`endif

endmodule
