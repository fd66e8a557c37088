// pip_perm_fred: FP reduction engine of the permute unit (the PERM specification,
// "Datapaths", FP reductions, and "Deviation from the architecture").
// Function: vfredusum, vfredosum, vfwredusum, vfwredosum, vfredmin, vfredmax in element order:
//   the accumulator starts as vs1's element 0 (VS1 step); source EGs wait in a buffer of
//   FBUF_DEPTH entries with their active-element bits; each active element in turn is sent
//   with the accumulator to a private pip_fma (FP_ADD, FP_WADD) or pip_fpmisc (FP_MIN,
//   FP_MAX), and the response becomes the accumulator; fflags are ORed. After the last EG the
//   result is ready for the FIN step.
// Handshakes: buffer credits are taken at launch and returned (o_fb_give) when an EG is done.
// Latency: one active element per 6 cycles (sums: request register + 5) or 4 (min/max); an
//   EG without active elements left in one cycle. FIN: pre-token registered at the end of its
//   D0 (token on o_res at D0 + 2).
module pip_perm_fred
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
#(
    parameter int unsigned FBUF_DEPTH = 2
) (
    // Clock and reset
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Step in its data cycle D0, its data and v0 bits
    input  logic                    i_d0_valid,
    // Each datapath uses the step fields of its own kinds only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pip_perm_step_t          i_d0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pip_eg_t                 i_data,
    input  logic           [DB-1:0] i_v0b,
    // FIN granted (clears the ready flag) and the ready flag
    input  logic                    i_fin_take,
    output logic                    o_ready,
    // One buffer credit returned
    output logic                    o_fb_give,
    // Pre-token (registered)
    output pip_perm_pre_t           o_pre,
    // Status
    output logic                    o_idle
);

  localparam int unsigned FB_CNT_W = $clog2(FBUF_DEPTH + 1);
  localparam int unsigned FE_W = (FEPE > 1) ? $clog2(FEPE) : 1;

  if (FBUF_DEPTH < 1) begin : gen_depth_check
    $error("pip_perm_fred: FBUF_DEPTH must be at least 1");
  end

  typedef struct packed {
    pip_eg_t         data;
    logic [FEPE-1:0] act;   // active body elements
    logic            last;
  } fb_ent_t;

  logic                         go;
  fb_ent_t                      fb_in;
  // Slots of FP elements only (SEW >= 32).
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [      DB-1:0]       act_db;
  /* verilator lint_on UNUSEDSIGNAL */
  fb_ent_t                      head;
  logic                         head_valid;
  logic                         fb_pop;
  logic    [FB_CNT_W-1:0]       fb_count;
  logic                         fb_full;
  logic                         fb_empty;
  logic                         fb_push_ready;
  logic    [  FEPE/2-1:0][63:0] hd64;  // head EG as 64-bit elements
  logic    [    FEPE-1:0][31:0] hd32;  // head EG as 32-bit elements

  assign go = i_d0_valid && (i_d0.path == PATH_FRED);
  assign fb_in.data = i_data;
  assign act_db = (i_d0.mask_en ? i_v0b : {DB{1'b1}}) & f_below_db(i_d0.hi_c) & f_eslots(i_d0.eew);
  assign fb_in.act = act_db[FEPE-1:0];
  assign fb_in.last = i_d0.vj == i_d0.jhi;

  pip_fifo #(
      .DEPTH     (FBUF_DEPTH),
      .T         (fb_ent_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_fb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(go && (i_d0.kind == K_SRC)),
      .o_push_ready(fb_push_ready),
      .i_push_data (fb_in),
      .o_pop_valid (head_valid),
      .i_pop_ready (fb_pop),
      .o_pop_data  (head),
      .o_count     (fb_count),
      .o_full      (fb_full),
      .o_empty     (fb_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------------------
  pip_perm_op_e                             op_r;
  logic                      [         1:0] u_r;
  logic                      [         2:0] frm_r;
  logic                      [        63:0] acc_r;
  logic                      [        63:0] acc_cur;
  logic                      [FFLAGS_W-1:0] fl_r;
  logic                      [    FEPE-1:0] done_r;  // elements of the head entry already sent
  logic                      [    FEPE-1:0] rem;
  logic                      [    FE_W-1:0] nxt;
  logic                                     wait_r;  // a request is in the unit
  logic                                     ready_r;
  logic                                     can_go;
  logic                                     issue;
  logic                      [        63:0] elem;
  pip_valu_pkg::pip_fu_req_t                req_r;
  pip_valu_pkg::pip_fu_req_t                fma_req;
  pip_valu_pkg::pip_fu_req_t                misc_req;
  pip_valu_pkg::pip_fu_rsp_t                fma_rsp;
  pip_valu_pkg::pip_fu_rsp_t                misc_rsp;
  logic                                     rsp_valid;
  logic                      [        63:0] rsp_data;
  logic                      [FFLAGS_W-1:0] rsp_fl;
  logic                                     is_minmax;
  logic                                     widen;

  assign rsp_valid = fma_rsp.valid || misc_rsp.valid;
  assign rsp_data = fma_rsp.valid ? fma_rsp.data : misc_rsp.data;
  assign rsp_fl = fma_rsp.valid ? fma_rsp.fflags : misc_rsp.fflags;
  assign acc_cur = rsp_valid ? rsp_data : acc_r;
  assign can_go = head_valid && (!wait_r || rsp_valid);
  assign rem = head.act & ~done_r;
  assign issue = can_go && (rem != '0);
  assign fb_pop = can_go && (rem == '0);
  assign is_minmax = (op_r == PERM_FREDMIN) || (op_r == PERM_FREDMAX);
  assign widen = (op_r == PERM_FWREDUSUM) || (op_r == PERM_FWREDOSUM);

  // Lowest element not yet sent
  always_comb begin
    nxt = '0;
    for (int i = FEPE - 1; i >= 0; i--) begin
      if (rem[i]) nxt = FE_W'(i);
    end
  end

  assign hd64 = head.data;
  assign hd32 = head.data;
  always_comb begin
    elem = '0;
    for (int unsigned e = 0; e < FEPE; e++) begin
      if (32'(nxt) == e) begin
        if (u_r != 2'd3) elem = XLEN'(hd32[e]);
        else if (e < FEPE / 2) elem = hd64[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r      <= 1'b0;
      ready_r     <= 1'b0;
      done_r      <= '0;
      req_r.valid <= 1'b0;
    end else begin
      req_r.valid <= issue;
      if (issue) wait_r <= 1'b1;
      else if (rsp_valid) wait_r <= 1'b0;
      if (issue) done_r <= done_r | (FEPE'(1) << nxt);
      else if (fb_pop) done_r <= '0;
      if (fb_pop && head.last) ready_r <= 1'b1;
      else if (i_fin_take) ready_r <= 1'b0;
    end
  end

  // Request fields: one active element, the accumulator as a, the element as b.
  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_r.op    <= 7'(is_minmax ? ((op_r == PERM_FREDMIN) ? FP_MIN : FP_MAX) :
                        (widen ? FP_WADD : FP_ADD));
      req_r.sew <= widen ? 2'd3 : u_r;
      req_r.a_ext <= 2'd0;
      req_r.b_ext <= widen;
      req_r.a <= acc_cur;
      req_r.b <= elem;
      req_r.c <= '0;
      req_r.ebit <= '0;
      req_r.eact <= 8'h01;
      req_r.ebase <= '0;
      req_r.vxrm <= '0;
      req_r.frm <= frm_r;
    end
  end

  // Accumulator and flags; VS1 starts an instruction.
  always_ff @(posedge i_clk) begin
    if (go && (i_d0.kind == K_VS1)) begin
      acc_r <= i_data[0];
      fl_r  <= '0;
      op_r  <= i_d0.op;
      u_r   <= i_d0.eew;
      frm_r <= i_d0.frm;
    end else if (rsp_valid) begin
      acc_r <= rsp_data;
      fl_r  <= fl_r | rsp_fl;
    end
  end

  always_comb begin
    fma_req        = req_r;
    fma_req.valid  = req_r.valid && !is_minmax;
    misc_req       = req_r;
    misc_req.valid = req_r.valid && is_minmax;
  end

  pip_fma u_fma (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (fma_req),
      .o_rsp  (fma_rsp)
  );

  pip_fpmisc u_fpmisc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (misc_req),
      .o_rsp  (misc_rsp)
  );

  assign o_fb_give = fb_pop;
  assign o_ready = ready_r;
  assign o_idle = fb_empty && !wait_r && !ready_r && !req_r.valid;

  // FIN: the accumulator into element 0 of vd (f_fin_pre, the result merge of both reduction
  // datapaths). The data fields load at a FIN and have no reset; valid and pop_old are control
  // state, cleared by reset and in every cycle without a FIN.
  logic fin;
  assign fin = go && (i_d0.kind == K_FIN);

  always_ff @(posedge i_clk) begin
    if (fin) begin
      o_pre <= f_fin_pre(i_d0, acc_r, fl_r);
    end
    if (!i_rst_n || !fin) begin
      o_pre.valid   <= 1'b0;
      o_pre.pop_old <= 1'b0;
    end
  end

  logic unused;
  assign unused = ^{fb_count, fb_full, fb_push_ready, fma_rsp.ebit, fma_rsp.vxsat, misc_rsp.ebit,
                    misc_rsp.vxsat};

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && (i_d0.kind == K_SRC) |-> !fb_full)
  else $error("pip_perm_fred: buffer push while full");
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> wait_r)
  else $error("pip_perm_fred: unit response without a request");
  a_one_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fma_rsp.valid && misc_rsp.valid))
  else $error("pip_perm_fred: two unit responses in one cycle");
  a_fin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fin |-> $past(ready_r, VRF_RD_LAT))
  else $error("pip_perm_fred: FIN without a result");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {go, head_valid, wait_r, ready_r, req_r.valid, rsp_valid}
  ))
  else $error("pip_perm_fred: control unknown");
`endif

endmodule : pip_perm_fred
