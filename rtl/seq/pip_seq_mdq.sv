// pip_seq_mdq: metadata queue of the arithmetic sequencer (the sequencer specification, section
// "Queue storage"): one entry per micro-op in the functional unit, pushed when the alignment
// stage fires and popped by the micro-op's response, which comes at least two cycles later.
// Storage: a body of DEPTH - 1 words in pip_ram_1r1w and its read register as the head. Every
//   push writes the body; the oldest body word is read into the head when the head is empty or
//   popped, so a word pushed in cycle t is the head from t+2 at the earliest (the response of
//   a micro-op fired in t comes in t+2 or later). There is no bypass and no multiplexer or
//   shift path per entry.
// Push: i_push only while o_ready: a free entry, or the head popped in the same cycle (the
//   queue holds exactly the micro-ops in flight, one per cycle of the response loop).
// Pop: i_pop takes the head; only legal while o_valid is high.
// Reset clears the control state (head valid, pointers, counts); the body has no reset.
module pip_seq_mdq
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter type         T     = pip_seq_md_t
) (
    // Clock and reset
    input  logic i_clk,
    input  logic i_rst_n,
    // Push side (alignment stage)
    input  logic i_push,
    input  T     i_push_data,
    output logic o_ready,
    // Pop side (result stage)
    output logic o_valid,
    output T     o_data,
    input  logic i_pop,
    // Status
    output logic o_empty
);

  localparam int unsigned W = $bits(T);
  localparam int unsigned BODY = DEPTH - 1;
  localparam int unsigned PTR_W = $clog2(BODY);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(BODY - 1);
  localparam logic [CNT_W-1:0] CNT_FULL = CNT_W'(DEPTH);

  if (DEPTH < 3) begin : gen_depth_check
    $error("pip_seq_mdq: DEPTH must be at least 3 (a head and a body of two words)");
  end
  // The body must stay a flop array (the RAM wrapper's policy, pip_ram_pkg): a macro would need
  // the MBIST route, which this unit does not have.
  if (pip_ram_pkg::ram_use_macro(BODY, W)) begin : gen_body_check
    $error("pip_seq_mdq: the RAM wrapper would build the body from macros (MBIST not routed)");
  end

  logic             hd_valid_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] body_cnt_r;  // words in the body, not yet read into the head
  logic [CNT_W-1:0] count_r;  // entries in the queue: body and head
  logic             full_r;
  logic             hd_free;  // the head is empty at the next edge unless refilled
  logic             body_rd;  // the oldest body word becomes the head
  logic [    W-1:0] unused_mbist;

  assign hd_free = i_pop || !hd_valid_r;
  assign body_rd = hd_free && (body_cnt_r != '0);
  assign o_ready = !full_r || i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_valid_r <= 1'b0;
    end else if (hd_free) begin
      hd_valid_r <= body_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else if (i_push) begin
      wr_ptr_r <= (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
    end else if (body_rd) begin
      rd_ptr_r <= (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_cnt_r <= '0;
    end else if (i_push != body_rd) begin
      body_cnt_r <= i_push ? body_cnt_r + 1'b1 : body_cnt_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      full_r  <= 1'b0;
    end else if (i_push != i_pop) begin
      count_r <= i_push ? count_r + 1'b1 : count_r - 1'b1;
      full_r  <= i_push && (count_r == CNT_FULL - 1'b1);
    end
  end

  // A read in the cycle of a write to the same word (full body, push and head refill) returns
  // the old word, the oldest entry.
  pip_ram_1r1w #(
      .WORDS(BODY),
      .WIDTH(W)
  ) u_body (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_re         (body_rd),
      .i_raddr      (rd_ptr_r),
      .o_rdata      (o_data),
      .i_we         (i_push),
      .i_waddr      (wr_ptr_r),
      .i_wdata      (i_push_data),
      .i_scan_en    (1'b0),
      .i_mbist_en   (1'b0),
      .i_mbist_we   (1'b0),
      .i_mbist_addr ('0),
      .i_mbist_wdata('0),
      .o_mbist_rdata(unused_mbist)
  );

  assign o_valid = hd_valid_r;
  assign o_empty = (count_r == '0);

`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready)
  else $error("pip_seq_mdq: push into a full queue");
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> hd_valid_r)
  else $error("pip_seq_mdq: pop of an empty queue");
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == body_cnt_r + CNT_W'(hd_valid_r)) && (full_r == (count_r == CNT_FULL)))
  else $error("pip_seq_mdq: counts inconsistent");
  // Only meaningful when the counter can represent values above DEPTH.
  if (DEPTH < (2 ** CNT_W) - 1) begin : gen_count_range
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_FULL)
    else $error("pip_seq_mdq: count out of range");
  end
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (body_cnt_r > CNT_W'(1)) |-> hd_valid_r)
  else $error("pip_seq_mdq: body words behind an empty head");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}))
  else $error("pip_seq_mdq: control input unknown");
`endif

endmodule
