// pip_seq_opq: one operand stream of the arithmetic sequencer (the sequencer specification,
// section "Operand streams"): launch credits and a request queue of DEPTH entries, data credits
// and a data queue of DATA_DEPTH entries.
// Launch: i_push takes a launch credit (legal only with o_avail) and queues the read of i_word.
// VRF: o_rreq shows the oldest queued read while a data credit is held, until i_rgnt; the grant
//   takes the data credit; data arrives on i_rrsp VRF_RD_LAT cycles after each grant and enters
//   the data queue.
// Consumer: o_valid/o_data show the oldest data, in its arrival cycle when the queue is empty
//   (fall-through); i_pop (only with o_valid) removes it and returns both credits.
// Loops: a launch credit is usable again VRF_RD_LAT + 2 + w cycles after it is taken, a data
//   credit VRF_RD_LAT + 1 + w cycles after its grant, where w is the cycles the data waits at
//   the head (or the request waits behind older requests of the stream).
module pip_seq_opq
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
#(
    parameter int unsigned DEPTH      = VRF_RD_LAT + 4,
    parameter int unsigned DATA_DEPTH = VRF_RD_LAT + 3,
    parameter pip_role_e   ROLE       = ROLE_VS2
) (
    // Clock and reset
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Launch side
    input  logic          i_push,
    input  pip_sbid_t     i_sb_id,
    input  pip_word_t     i_word,
    output logic          o_avail,
    // VRF read port of this role
    output pip_vrf_rreq_t o_rreq,
    input  logic          i_rgnt,
    input  pip_vrf_rrsp_t i_rrsp,
    // Consumer side
    output logic          o_valid,
    output pip_eg_t       o_data,
    input  logic          i_pop,
    // Status: no credit out (nothing queued or in flight)
    output logic          o_empty
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned DCNT_W = $clog2(DATA_DEPTH + 1);

  if (DEPTH < 3) begin : gen_depth_check
    $error("pip_seq_opq: DEPTH must be at least 3");
  end
  if ((DATA_DEPTH < 2) || (DATA_DEPTH > DEPTH)) begin : gen_data_depth_check
    $error("pip_seq_opq: DATA_DEPTH must be at least 2 and at most DEPTH");
  end
  if (VRF_RD_LAT < 2) begin : gen_lat_check
    $error("pip_seq_opq: VRF_RD_LAT must be at least 2");
  end

  pip_seq_rq_t                  rq_in;
  pip_seq_rq_t                  rq_head;
  logic                         rq_valid;
  logic        [     CNT_W-1:0] credit_count;
  logic        [VRF_RD_LAT-1:0] gnt_pipe_r;
  logic                         unused_fifo;
  logic                         rq_push_ready;
  logic        [     CNT_W-1:0] rq_count;
  logic                         rq_full;
  logic                         rq_empty;
  logic                         dcredit_avail;
  logic        [    DCNT_W-1:0] dcredit_count;
  logic                         rreq_valid;
  logic                         dq_push_ready;
  logic        [    DCNT_W-1:0] dq_count;
  logic                         dq_full;
  logic                         dq_empty;

  assign rq_in.sb_id = i_sb_id;
  assign rq_in.word  = i_word;

  pip_credit_cnt #(
      .CREDITS(DEPTH),
      .GIVE_W (1)
  ) u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_push),
      .i_give (i_pop),
      .o_avail(o_avail),
      .o_count(credit_count)
  );

  // Data credits: a request is shown only with room for its data, so the data queue holds
  // DATA_DEPTH entries although DEPTH reads may be launched (the later ones wait as requests).
  pip_credit_cnt #(
      .CREDITS(DATA_DEPTH),
      .GIVE_W (1)
  ) u_dcredit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_rgnt),
      .i_give (i_pop),
      .o_avail(dcredit_avail),
      .o_count(dcredit_count)
  );

  // Requests: never full, as every entry holds a credit.
  pip_fifo #(
      .DEPTH       (DEPTH),
      .T           (pip_seq_rq_t),
      .FALL_THROUGH(1'b0),
      .CHECK_PUSH  (1'b1),
      .CHECK_POP   (1'b1)
  ) u_rq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push),
      .o_push_ready(rq_push_ready),
      .i_push_data (rq_in),
      .o_pop_valid (rq_valid),
      .i_pop_ready (i_rgnt),
      .o_pop_data  (rq_head),
      .o_count     (rq_count),
      .o_full      (rq_full),
      .o_empty     (rq_empty)
  );

  assign rreq_valid = rq_valid && dcredit_avail;

  always_comb begin
    o_rreq       = '0;
    o_rreq.valid = rreq_valid;
    o_rreq.sb_id = rq_head.sb_id;
    o_rreq.role  = ROLE;
    o_rreq.word  = rq_head.word;
  end

  // Data: never full, as every entry holds a data credit.
  pip_fifo #(
      .DEPTH       (DATA_DEPTH),
      .T           (pip_eg_t),
      .FALL_THROUGH(1'b1),
      .CHECK_PUSH  (1'b1),
      .CHECK_POP   (1'b1)
  ) u_dq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_rrsp.valid),
      .o_push_ready(dq_push_ready),
      .i_push_data (i_rrsp.data),
      .o_pop_valid (o_valid),
      .i_pop_ready (i_pop),
      .o_pop_data  (o_data),
      .o_count     (dq_count),
      .o_full      (dq_full),
      .o_empty     (dq_empty)
  );

  assign o_empty = (credit_count == CNT_W'(DEPTH));

  // Grants in flight, to check that data comes exactly VRF_RD_LAT cycles after each grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_pipe_r <= '0;
    end else begin
      gnt_pipe_r <= {gnt_pipe_r[VRF_RD_LAT-2:0], i_rgnt && rreq_valid};
    end
  end

  // Ready and status outputs of the queues are implied by the credits.
  assign unused_fifo = ^{rq_push_ready, rq_count, rq_full, rq_empty, dq_push_ready, dq_count,
                         dq_full, dq_empty, dcredit_count};

`ifndef SYNTHESIS
  a_grant_only_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rgnt |-> rreq_valid)
  else $error("pip_seq_opq: grant without a request");
  a_data_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rrsp.valid == gnt_pipe_r[VRF_RD_LAT-1])
  else $error("pip_seq_opq: read data not VRF_RD_LAT cycles after a grant");
  a_push_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_avail)
  else $error("pip_seq_opq: launch without a credit");
  a_rreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rreq.valid && !i_rgnt |=> o_rreq.valid && $stable(
      o_rreq
  ))
  else $error("pip_seq_opq: request changed before its grant");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push, i_rgnt, i_rrsp.valid, i_pop}
  ))
  else $error("pip_seq_opq: control input unknown");
`endif

endmodule
