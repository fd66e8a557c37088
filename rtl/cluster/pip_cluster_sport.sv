// pip_cluster_sport: host scalar arithmetic port of the shared cluster (the shared cluster
// specification, "Scalar port"; the host interface specification, "Scalar arithmetic port").
// Function: takes the host's F, D and M operations into an input register, maps each to a
//   one-element unit operation of lane 0 (NaN-box check of FP32 operands), gives it a slot of
//   lane 0's pipelined unit (FMA, FP miscellaneous, multiplier) or sends it to lane 0's
//   divider, and returns the result (NaN-boxed FP32 results, sign-extended 32-bit results,
//   compare results as 0/1) with its id through the output register.
// Slots: the port plans a slot two cycles ahead, so that the channel's i_fu_ready is low in
//   the cycle before the slot and the channel's vector micro-op of that cycle slips by one
//   cycle in all lanes. A channel never gets two scalar slots in consecutive cycles (vector
//   work keeps at least every other slot): a request whose channel had the scalar slot before
//   waits one cycle. ARITH2's i_fu_ready is a register here; for ARITH1 the port gives the
//   hold to pip_cluster_a1, which owns that channel's i_fu_ready register.
// Lane 0's slot: o_s_sel is one registered valid per pipelined unit (one-hot), so that lane 0
//   selects each unit's request from a flop, with no unit decode on its input path.
// Handshakes: i_sreq valid/ready (ready registered: the input register is free next cycle);
//   lane 0's divider valid/ready on request and response; o_srsp never back-pressured.
// Latency: request handshake in cycle 0, input register 1, slot 2 (3 after a wait), unit
//   result 7 (8), o_srsp_valid 8 (9). Divider results go out in a cycle without a pipelined
//   result; responses may leave out of request order.
module pip_cluster_sport
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_cluster_pkg::*;
(
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Host scalar arithmetic port
    input  logic                       i_sreq_valid,
    output logic                       o_sreq_ready,
    input  pip_sreq_t                  i_sreq,
    output logic                       o_srsp_valid,
    output pip_srsp_t                  o_srsp,
    // Channel hold-off: ARITH1 through pip_cluster_a1, ARITH2 directly
    output logic                       o_a1_mul_hold,
    output logic                       o_a2_fu_ready,
    // Lane 0: scalar slot of a pipelined unit (one valid per unit) and its result 5 cycles later
    output logic        [CL_NSLOT-1:0] o_s_sel,
    output pip_fu_req_t                o_s_req,
    input  logic                       i_s_rsp_valid,
    input  pip_fu_rsp_t                i_s_rsp,
    // Lane 0: divider scalar port
    output logic                       o_sd_valid,
    input  logic                       i_sd_ready,
    output pip_fu_req_t                o_sd_req,
    input  logic                       i_sd_rsp_valid,
    output logic                       o_sd_rsp_ready,
    input  pip_fu_rsp_t                i_sd_rsp,
    // Status: no request held or in flight
    output logic                       o_idle
);

  localparam int unsigned LAT = 5;  // slot to lane 0's scalar result
  localparam int unsigned SD_IDS = 2;  // divider requests accepted and not yet answered
  localparam logic [XLEN-1:0] FP32_CANON_NAN = XLEN'(32'h7fc0_0000);

  // Path of an operation
  typedef enum logic [1:0] {
    PATH_FMA  = 2'd0,
    PATH_MISC = 2'd1,
    PATH_MUL  = 2'd2,
    PATH_DIV  = 2'd3
  } path_e;

  // Result formatting at the output register
  typedef enum logic [2:0] {
    RES_RAW    = 3'd0,  // the 64-bit word
    RES_NANBOX = 3'd1,  // FP32 result in [31:0], upper half all ones
    RES_SEXT   = 3'd2,  // 32-bit integer in [31:0], sign-extended
    RES_ZEXT   = 3'd3,  // FP32 classify mask in [31:0], zero-extended
    RES_CMP    = 3'd4   // compare: ebit[0] as 0 or 1
  } res_kind_e;

  typedef struct packed {
    logic [SCALAR_ID_W-1:0] id;
    res_kind_e              kind;
  } rsp_info_t;

  typedef struct packed {
    path_e       path;
    pip_fu_req_t req;
    res_kind_e   kind;
  } map_t;

  // ---------------------------------------------------------------------------------------
  // Operation mapping (the shared cluster specification, "Scalar port", mapping table)
  // ---------------------------------------------------------------------------------------
  function automatic path_e f_path(input pip_sop_e op);
    case (op)
      SOP_FADD, SOP_FSUB, SOP_FMUL, SOP_FMADD, SOP_FMSUB, SOP_FNMSUB, SOP_FNMADD: return PATH_FMA;
      SOP_MUL, SOP_MULH, SOP_MULHSU, SOP_MULHU: return PATH_MUL;
      SOP_FDIV, SOP_FSQRT, SOP_DIV, SOP_DIVU, SOP_REM, SOP_REMU: return PATH_DIV;
      default: return PATH_MISC;
    endcase
  endfunction

  // ARITH1 hosts the multiplier, ARITH2 the FMA and the FP miscellaneous unit.
  function automatic logic f_is_a1(input path_e p);
    return (p == PATH_MUL);
  endfunction

  function automatic logic [XLEN-1:0] f_box(input logic [XLEN-1:0] v, input logic chk);
    return (chk && (v[XLEN-1:32] != '1)) ? FP32_CANON_NAN : v;
  endfunction

  function automatic map_t f_map(input pip_sreq_t q);
    map_t       m;
    logic       src_s;  // the FP source operands are single precision
    logic [1:0] fsew;
    logic       long_i;  // integer side is 64 bits (L, LU)
    logic       uns_i;  // integer side is unsigned (WU, LU)
    logic       unused_id;  // the id travels beside the unit request
    unused_id   = ^q.id;
    m           = '0;
    m.path      = f_path(q.op);
    m.kind      = RES_RAW;
    m.req.valid = 1'b1;
    m.req.eact  = 8'b0000_0001;
    m.req.frm   = q.rm;
    fsew        = q.fmt_d ? 2'd3 : 2'd2;
    long_i      = q.int_fmt[1];
    uns_i       = q.int_fmt[0];
    // fmt_d is the destination format of FCVT_F2F and the only FP format of the others.
    src_s       = (q.op == SOP_FCVT_F2F) ? q.fmt_d : !q.fmt_d;
    if (q.op == SOP_FCVT_I2F || (q.op >= SOP_MUL)) begin
      src_s = 1'b0;
    end
    m.req.a   = f_box(q.a, src_s);
    m.req.b   = f_box(q.b, src_s);
    m.req.c   = f_box(q.c, src_s);
    m.req.sew = fsew;
    if (!q.fmt_d) begin
      m.kind = RES_NANBOX;
    end
    case (q.op)
      SOP_FADD:   m.req.op = 7'(FP_ADD);
      SOP_FSUB:   m.req.op = 7'(FP_SUB);
      SOP_FMUL:   m.req.op = 7'(FP_MUL);
      SOP_FDIV:   m.req.op = 7'(MUL_FDIV);
      SOP_FSQRT:  m.req.op = 7'(MUL_FSQRT);
      // rs1 * rs2 + rs3 = +(b * a) + c with a = rs1, b = rs2, c = rs3
      SOP_FMADD:  m.req.op = 7'(FP_MACC);
      SOP_FMSUB:  m.req.op = 7'(FP_MSAC);
      SOP_FNMSUB: m.req.op = 7'(FP_NMSAC);
      SOP_FNMADD: m.req.op = 7'(FP_NMACC);
      SOP_FSGNJ:  m.req.op = 7'(FP_SGNJ);
      SOP_FSGNJN: m.req.op = 7'(FP_SGNJN);
      SOP_FSGNJX: m.req.op = 7'(FP_SGNJX);
      SOP_FMIN:   m.req.op = 7'(FP_MIN);
      SOP_FMAX:   m.req.op = 7'(FP_MAX);
      SOP_FEQ, SOP_FLT, SOP_FLE: begin
        m.req.op = (q.op == SOP_FEQ) ? 7'(FP_MEQ) : ((q.op == SOP_FLT) ? 7'(FP_MLT) : 7'(FP_MLE));
        m.kind   = RES_CMP;
      end
      SOP_FCLASS: begin
        m.req.op = 7'(FP_CLASS);
        m.kind   = q.fmt_d ? RES_RAW : RES_ZEXT;
      end
      SOP_FCVT_F2I: begin
        m.kind = long_i ? RES_RAW : RES_SEXT;
        if (!q.fmt_d && !long_i) begin
          m.req.op = uns_i ? 7'(FP_CVT_XU_F) : 7'(FP_CVT_X_F);
        end else if (!q.fmt_d) begin
          // FP32 to a 64-bit integer: widening conversion of a[31:0]
          m.req.op    = uns_i ? 7'(FP_WCVT_XU_F) : 7'(FP_WCVT_X_F);
          m.req.sew   = 2'd3;
          m.req.a_ext = 2'd1;
        end else if (!long_i) begin
          // FP64 to a 32-bit integer: narrowing conversion, result in [31:0]
          m.req.op = uns_i ? 7'(FP_NCVT_XU_F) : 7'(FP_NCVT_X_F);
        end else begin
          m.req.op = uns_i ? 7'(FP_CVT_XU_F) : 7'(FP_CVT_X_F);
        end
      end
      SOP_FCVT_I2F: begin
        if (!q.fmt_d && !long_i) begin
          m.req.op = uns_i ? 7'(FP_CVT_F_XU) : 7'(FP_CVT_F_X);
        end else if (!q.fmt_d) begin
          // 64-bit integer to FP32: narrowing conversion, result in [31:0]
          m.req.op  = uns_i ? 7'(FP_NCVT_F_XU) : 7'(FP_NCVT_F_X);
          m.req.sew = 2'd3;
        end else if (!long_i) begin
          // 32-bit integer to FP64: widening conversion of a[31:0]
          m.req.op    = uns_i ? 7'(FP_WCVT_F_XU) : 7'(FP_WCVT_F_X);
          m.req.a_ext = 2'd1;
        end else begin
          m.req.op = uns_i ? 7'(FP_CVT_F_XU) : 7'(FP_CVT_F_X);
        end
      end
      SOP_FCVT_F2F: begin
        m.req.sew = 2'd3;
        if (q.fmt_d) begin
          m.req.op    = 7'(FP_WCVT_F_F);
          m.req.a_ext = 2'd1;
        end else begin
          m.req.op = 7'(FP_NCVT_F_F);
        end
      end
      SOP_MUL, SOP_MULH, SOP_MULHSU, SOP_MULHU, SOP_DIV, SOP_DIVU, SOP_REM, SOP_REMU: begin
        case (q.op)
          SOP_MUL:    m.req.op = 7'(MUL_MUL);
          SOP_MULH:   m.req.op = 7'(MUL_MULH);
          SOP_MULHSU: m.req.op = 7'(MUL_MULHSU);
          SOP_MULHU:  m.req.op = 7'(MUL_MULHU);
          SOP_DIV:    m.req.op = 7'(MUL_DIV);
          SOP_DIVU:   m.req.op = 7'(MUL_DIVU);
          SOP_REM:    m.req.op = 7'(MUL_REM);
          default:    m.req.op = 7'(MUL_REMU);
        endcase
        m.req.sew = q.word ? 2'd2 : 2'd3;
        m.kind    = q.word ? RES_SEXT : RES_RAW;
      end
      default: begin
        // Not an operation of pip_sop_e (host error, assertion): one response, result
        // unspecified.
        m.req.op = 7'(FP_SGNJ);
        m.kind   = RES_RAW;
      end
    endcase
    return m;
  endfunction

  function automatic logic [XLEN-1:0] f_format(input logic [XLEN-1:0] d, input logic cmp,
                                               input res_kind_e k);
    case (k)
      RES_NANBOX: return {32'hFFFF_FFFF, d[31:0]};
      RES_SEXT:   return {{32{d[31]}}, d[31:0]};
      RES_ZEXT:   return {32'h0000_0000, d[31:0]};
      RES_CMP:    return XLEN'(cmp);
      default:    return d;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Input register and slot planning
  // ---------------------------------------------------------------------------------------
  logic      in_v_r;
  pip_sreq_t in_r;
  logic      in_plan_r;  // in_r moves to the slot register at the end of this cycle
  map_t      in_map;
  logic      in_pipe;  // in_r needs a pipelined unit
  logic      in_move_pipe;
  logic      in_move_div;
  logic      in_free;
  logic      in_v_nxt;
  logic      accept;
  path_e     new_path;
  logic      new_pipe;
  logic      cand_in;  // in_r waits and is planned now
  logic      cand_new;  // the accepted request is planned now
  logic      same_chan;  // in_r and the accepted request use the same channel
  logic      div_wait;  // in_r is a divider request that stays in the input register
  logic      plan_nxt;
  logic      plan_a1;
  logic      sreq_ready_r;
  logic      sreq_ready_nxt;
  logic      a2_ready_r;
  logic      sd_v_r;
  logic      sd_fire;
  logic      sd_v_nxt;

  assign in_map = f_map(in_r);
  assign in_pipe = (in_map.path != PATH_DIV);
  assign in_move_pipe = in_v_r && in_plan_r;
  assign in_move_div = in_v_r && !in_pipe && (!sd_v_r || sd_fire);
  assign in_free = !in_v_r || in_move_pipe || in_move_div;
  assign accept = i_sreq_valid && sreq_ready_r;
  assign in_v_nxt = accept || (in_v_r && !in_free);
  assign new_path = f_path(i_sreq.op);
  assign new_pipe = (new_path != PATH_DIV);

  // A waiting in_r had its channel's slot in the cycle before; the next cycle's slot is not
  // scalar (nothing moves now), so it is planned for the cycle after next. A new request is
  // planned unless in_r takes the next cycle's slot of the same channel.
  assign cand_in = in_v_r && !in_free && in_pipe;
  assign same_chan = (f_is_a1(in_map.path) == f_is_a1(new_path));
  assign cand_new = accept && new_pipe && !(in_move_pipe && same_chan);
  assign plan_nxt = cand_in || cand_new;
  assign plan_a1 = cand_in ? f_is_a1(in_map.path) : f_is_a1(new_path);

  // The input register is free next cycle when it is empty, moves to its slot, or moves to
  // an empty divider request register.
  assign div_wait = in_v_r && !in_free && !in_pipe;
  assign sreq_ready_nxt = !in_v_nxt || plan_nxt || ((div_wait || (accept && !new_pipe)) &&
                                                    !sd_v_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_v_r       <= 1'b0;
      in_plan_r    <= 1'b0;
      sreq_ready_r <= 1'b0;
      a2_ready_r   <= 1'b0;
    end else begin
      in_v_r       <= in_v_nxt;
      in_plan_r    <= plan_nxt;
      sreq_ready_r <= sreq_ready_nxt;
      a2_ready_r   <= !(plan_nxt && !plan_a1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_r <= i_sreq;
    end
  end

  assign o_sreq_ready  = sreq_ready_r;
  assign o_a1_mul_hold = plan_nxt && plan_a1;
  assign o_a2_fu_ready = a2_ready_r;

  // ---------------------------------------------------------------------------------------
  // Slot register (lane 0's pipelined units) and the result tag pipeline
  // ---------------------------------------------------------------------------------------
  logic                        slot_v;
  logic         [CL_NSLOT-1:0] slot_sel_r;  // one-hot by pip_cl_unit_e
  pip_fu_req_t                 slot_req_r;
  rsp_info_t                   slot_info_r;
  logic                        sh_v_r                                  [LAT];
  rsp_info_t                   sh_info_r                               [LAT];
  logic                        pipe_due;
  rsp_info_t                   pipe_info;
  pip_cl_unit_e                in_unit;

  always_comb begin
    case (in_map.path)
      PATH_FMA: in_unit = CL_FMA;
      PATH_MUL: in_unit = CL_IMUL;
      default:  in_unit = CL_FPMISC;
    endcase
  end

  // The slot's unit is decoded here, into one registered valid per unit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_sel_r <= '0;
    end else begin
      for (int unsigned u = 0; u < CL_NSLOT; u++) begin
        slot_sel_r[u] <= in_move_pipe && (in_unit == pip_cl_unit_e'(u));
      end
    end
  end

  assign slot_v = |slot_sel_r;

  always_ff @(posedge i_clk) begin
    if (in_move_pipe) begin
      slot_req_r       <= in_map.req;
      slot_info_r.id   <= in_r.id;
      slot_info_r.kind <= in_map.kind;
    end
  end

  // sh[i] holds the slot of i + 1 cycles ago; the last one is due at lane 0's output.
  for (genvar i = 0; i < LAT; i++) begin : gen_sh
    logic      v_in;
    rsp_info_t d_in;
    if (i == 0) begin : gen_first
      assign v_in = slot_v;
      assign d_in = slot_info_r;
    end else begin : gen_next
      assign v_in = sh_v_r[i-1];
      assign d_in = sh_info_r[i-1];
    end
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sh_v_r[i] <= 1'b0;
      end else begin
        sh_v_r[i] <= v_in;
      end
    end
    always_ff @(posedge i_clk) begin
      if (v_in) begin
        sh_info_r[i] <= d_in;
      end
    end
  end

  assign pipe_due  = sh_v_r[LAT-1];
  assign pipe_info = sh_info_r[LAT-1];

  always_comb begin
    o_s_sel       = slot_sel_r;
    o_s_req       = slot_req_r;
    o_s_req.valid = slot_v;
  end

  // ---------------------------------------------------------------------------------------
  // Divider path: request register, ids of the requests the divider holds
  // ---------------------------------------------------------------------------------------
  pip_fu_req_t                        sd_req_r;
  rsp_info_t                          sd_info_r;
  logic                               ids_ready;
  logic                               ids_valid;
  rsp_info_t                          ids_head;
  logic                               sd_rsp_fire;
  logic        [$clog2(SD_IDS+1)-1:0] ids_count;
  logic                               ids_full;
  logic                               ids_empty;

  assign o_sd_valid     = sd_v_r && ids_ready;
  assign sd_fire        = o_sd_valid && i_sd_ready;
  assign sd_v_nxt       = in_move_div || (sd_v_r && !sd_fire);
  // A pipelined result cannot wait: the divider's result goes out in another cycle.
  assign o_sd_rsp_ready = !pipe_due;
  assign sd_rsp_fire    = i_sd_rsp_valid && o_sd_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sd_v_r <= 1'b0;
    end else begin
      sd_v_r <= sd_v_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_move_div) begin
      sd_req_r       <= in_map.req;
      sd_info_r.id   <= in_r.id;
      sd_info_r.kind <= in_map.kind;
    end
  end

  always_comb begin
    o_sd_req       = sd_req_r;
    o_sd_req.valid = o_sd_valid;
  end

  pip_fifo #(
      .DEPTH       (SD_IDS),
      .T           (rsp_info_t),
      .FALL_THROUGH(1'b0),
      .CHECK_PUSH  (1'b1),
      .CHECK_POP   (1'b1)
  ) u_sd_ids (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(sd_fire),
      .o_push_ready(ids_ready),
      .i_push_data (sd_info_r),
      .o_pop_valid (ids_valid),
      .i_pop_ready (sd_rsp_fire),
      .o_pop_data  (ids_head),
      .o_count     (ids_count),
      .o_full      (ids_full),
      .o_empty     (ids_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------------------
  logic      out_v_r;
  pip_srsp_t out_r;
  pip_srsp_t out_nxt;

  always_comb begin
    if (pipe_due) begin
      out_nxt.id     = pipe_info.id;
      out_nxt.result = f_format(i_s_rsp.data, i_s_rsp.ebit[0], pipe_info.kind);
      out_nxt.fflags = i_s_rsp.fflags;
    end else begin
      out_nxt.id     = ids_head.id;
      out_nxt.result = f_format(i_sd_rsp.data, i_sd_rsp.ebit[0], ids_head.kind);
      out_nxt.fflags = i_sd_rsp.fflags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_v_r <= 1'b0;
    end else begin
      out_v_r <= pipe_due || sd_rsp_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_due || sd_rsp_fire) begin
      out_r <= out_nxt;
    end
  end

  assign o_srsp_valid = out_v_r;
  assign o_srsp       = out_r;

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------
  logic [LAT-1:0] sh_v;
  for (genvar i = 0; i < LAT; i++) begin : gen_sh_v
    assign sh_v[i] = sh_v_r[i];
  end

  assign o_idle = !in_v_r && !slot_v && (sh_v == '0) && !sd_v_r && ids_empty && !out_v_r;

  // The id count and full flag are covered by the handshake (push only with ids_ready).
  logic unused_ids;
  assign unused_ids = ^{ids_count, ids_full, ids_valid, i_s_rsp.valid, i_s_rsp.vxsat,
                        i_s_rsp.ebit[7:1], i_sd_rsp.valid, i_sd_rsp.vxsat, i_sd_rsp.ebit[7:1]};

`ifndef SYNTHESIS
  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> in_free)
  else $error("pip_cluster_sport: request accepted while the input register stays full");
  a_scalar_rsp_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s_rsp_valid == pipe_due)
  else $error("pip_cluster_sport: lane 0 scalar result not 5 cycles after its slot");
  a_sd_rsp_has_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sd_rsp_valid |-> ids_valid)
  else $error("pip_cluster_sport: divider result without an outstanding request");
  a_slot_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_move_pipe && slot_v |-> (slot_sel_r[CL_IMUL] != (in_unit == CL_IMUL)))
  else $error("pip_cluster_sport: a channel got two scalar slots in consecutive cycles");
  a_slot_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_sel_r))
  else $error("pip_cluster_sport: scalar slot selects more than one unit");
  a_plan_pipelined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_plan_r |-> in_v_r && in_pipe)
  else $error("pip_cluster_sport: slot planned for no pipelined request");
  a_sreq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sreq_valid |-> (i_sreq.op <= SOP_REMU))
  else $error("pip_cluster_sport: scalar operation code outside pip_sop_e");
  a_sreq_rm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sreq_valid && (i_sreq.op < SOP_MUL) |-> (i_sreq.rm <= 3'd4))
  else $error("pip_cluster_sport: scalar FP request with a rounding mode other than RNE .. RMM");
  // Ids of the accepted requests not yet answered: the host uses an id at most once among
  // them (the host interface specification, "Scalar arithmetic port").
  logic [2**SCALAR_ID_W-1:0] id_busy_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r <= '0;
    end else begin
      if (o_srsp_valid) begin
        id_busy_r[o_srsp.id] <= 1'b0;
      end
      if (accept) begin
        id_busy_r[i_sreq.id] <= 1'b1;
      end
    end
  end
  a_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> !id_busy_r[i_sreq.id] || (o_srsp_valid && (o_srsp.id == i_sreq.id)))
  else $error("pip_cluster_sport: scalar request id reused while outstanding");
  a_rsp_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srsp_valid |-> id_busy_r[o_srsp.id])
  else $error("pip_cluster_sport: response for an id that is not outstanding");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_sreq_valid, i_s_rsp_valid, i_sd_ready, i_sd_rsp_valid}
  ))
  else $error("pip_cluster_sport: control input unknown");
`endif

endmodule : pip_cluster_sport
