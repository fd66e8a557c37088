// pip_fifo: first-in first-out queue built from flops, any DEPTH >= 1.
// Push: i_push_valid/o_push_ready/i_push_data. o_push_ready = !o_full, from registers only, so
//   a full FIFO does not take a push in the cycle it is popped.
// Pop: o_pop_valid/i_pop_ready/o_pop_data, oldest entry first.
// Latency: FALL_THROUGH = 0: an entry pushed in cycle t is visible from cycle t+1; the pop side
//   comes from the storage flops through the read multiplexer.
//   FALL_THROUGH = 1: while empty, a pushed entry is shown on the pop side in the same cycle and
//   is not stored if popped in that cycle.
// o_count/o_full/o_empty are registered and count stored entries.
// i_flush empties the FIFO at the next edge; it gates no output in its own cycle (a push in the
//   flush cycle is discarded, a pop in that cycle delivers the shown entry).
// CHECK_PUSH/CHECK_POP: the producer/consumer is credit-controlled, so a push while full or a
//   pop request while nothing is valid is a design error caught by the assertions.
module pip_fifo #(
    parameter  int unsigned DEPTH        = 2,
    parameter  int unsigned WIDTH        = 8,
    parameter  type         T            = logic             [WIDTH-1:0],
    parameter  bit          FALL_THROUGH = 1'b0,
    parameter  bit          CHECK_PUSH   = 1'b0,
    parameter  bit          CHECK_POP    = 1'b0,
    localparam int unsigned CNT_W        = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Synchronous clear
    input  logic             i_flush,
    // Push side
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  T                 i_push_data,
    // Pop side
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output T                 o_pop_data,
    // Status
    output logic [CNT_W-1:0] o_count,
    output logic             o_full,
    output logic             o_empty
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] CNT_FULL = CNT_W'(DEPTH);

  if (DEPTH < 1) begin : gen_depth_check
    $error("pip_fifo: DEPTH must be at least 1");
  end
  if (WIDTH < 1) begin : gen_width_check
    $error("pip_fifo: WIDTH must be at least 1");
  end

  T                 mem_r      [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             full_r;
  logic             empty_r;
  logic             push_fire;
  logic             pop_fire;
  logic             bypass;
  logic             store;
  logic             unstore;

  // Handshakes. In fall-through mode an entry pushed into an empty FIFO and popped in the same
  // cycle bypasses the storage: it neither stores nor unstores.
  assign o_push_ready = !full_r;
  assign push_fire    = i_push_valid && o_push_ready;
  assign pop_fire     = o_pop_valid && i_pop_ready;
  assign bypass       = FALL_THROUGH && empty_r;
  assign store        = push_fire && !(bypass && i_pop_ready);
  assign unstore      = pop_fire && !bypass;

  // Pop side
  always_comb begin
    if (bypass) begin
      o_pop_valid = i_push_valid;
      o_pop_data  = i_push_data;
    end else begin
      o_pop_valid = !empty_r;
      o_pop_data  = mem_r[rd_ptr_r];
    end
  end

  // Pointers wrap at DEPTH-1 by compare, so DEPTH need not be a power of two.
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    if (store) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
    end
  end

  always_comb begin
    rd_ptr_nxt = rd_ptr_r;
    if (unstore) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  // Occupancy
  always_comb begin
    count_nxt = count_r;
    if (store && !unstore) begin
      count_nxt = count_r + 1'b1;
    end else if (unstore && !store) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      full_r   <= (count_nxt == CNT_FULL);
      empty_r  <= (count_nxt == '0);
    end
  end

  // Storage, no reset
  always_ff @(posedge i_clk) begin
    if (store) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_count = count_r;
  assign o_full  = full_r;
  assign o_empty = empty_r;

`ifndef SYNTHESIS
  // Every check is one expression, so the formal proof (dv/formal, the test plan's "Formal")
  // proves these same assertions.
  localparam logic [PTR_W:0] PTR_END = (PTR_W + 1)'(DEPTH);

  // Pointer distance: the write pointer is count entries after the read pointer, modulo DEPTH.
  logic [PTR_W:0] chk_wr_ptr;
  always_comb begin
    chk_wr_ptr = {1'b0, rd_ptr_r} + (PTR_W + 1)'(count_r);
    if (chk_wr_ptr >= PTR_END) begin
      chk_wr_ptr = chk_wr_ptr - PTR_END;
    end
  end

  // Watched entry: a checker that follows one stored entry from its push to its pop. chk_pos_r
  // counts the stored entries ahead of it. In simulation the next stored entry is watched
  // whenever none is; in the formal proof chk_start is free, so every entry can be the watched
  // one, which makes the order check complete.
  logic             chk_start;
  logic             chk_trk_r;
  logic [CNT_W-1:0] chk_pos_r;
  T                 chk_data_r;
  logic             chk_head;  // the watched entry leaves in this cycle
  logic [  PTR_W:0] chk_slot;  // storage slot of the watched entry
  T                 chk_slot_data;
`ifdef FORMAL
  (* anyseq *) logic chk_free;
  assign chk_start = chk_free;
`else
  assign chk_start = 1'b1;
`endif
  assign chk_head = chk_trk_r && unstore && (chk_pos_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chk_trk_r <= 1'b0;
      chk_pos_r <= '0;
    end else if (!chk_trk_r) begin
      chk_trk_r <= store && chk_start;
      chk_pos_r <= count_r - CNT_W'(unstore);
    end else begin
      chk_trk_r <= !chk_head;
      chk_pos_r <= chk_pos_r - CNT_W'(unstore);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!chk_trk_r && store) begin
      chk_data_r <= i_push_data;
    end
  end

  always_comb begin
    chk_slot = {1'b0, rd_ptr_r} + (PTR_W + 1)'(chk_pos_r);
    if (chk_slot >= PTR_END) begin
      chk_slot = chk_slot - PTR_END;
    end
    chk_slot_data = mem_r[chk_slot[PTR_W-1:0]];
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store && full_r))
  else $error("pip_fifo: push into a full FIFO");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(unstore && empty_r))
  else $error("pip_fifo: pop from an empty FIFO");
  // Only meaningful when the counter can represent values above DEPTH.
  if (DEPTH < (2 ** CNT_W) - 1) begin : gen_count_range
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_FULL)
    else $error("pip_fifo: count out of range");
  end
  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (full_r == (count_r == CNT_FULL)) && (empty_r == (count_r == '0)))
  else $error("pip_fifo: full/empty flags inconsistent with count");
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({1'b0, rd_ptr_r} < PTR_END) && (chk_wr_ptr[PTR_W-1:0] == wr_ptr_r))
  else $error("pip_fifo: pointers inconsistent with count");
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid == (!empty_r || (FALL_THROUGH && i_push_valid)))
  else $error("pip_fifo: pop side valid without an entry");
  // The watched entry is still stored (not lost), in its slot, with its data.
  a_watch_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !chk_trk_r || ((chk_pos_r < count_r) && (chk_slot_data == chk_data_r)))
  else $error("pip_fifo: watched entry lost or changed");
  // First in, first out: the watched entry leaves after exactly the entries ahead of it.
  a_data_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !chk_head || (o_pop_data == chk_data_r))
  else $error("pip_fifo: entry popped out of order or changed");
  if (CHECK_PUSH) begin : gen_check_push
    a_push_when_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push_valid && full_r))
    else $error("pip_fifo: push while full (credit error)");
  end
  if (CHECK_POP) begin : gen_check_pop
    a_pop_when_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop_ready && !o_pop_valid))
    else $error("pip_fifo: pop while empty (credit error)");
  end
`ifndef FORMAL
  // X check: the formal model is two-valued.
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid, i_pop_ready, i_flush}
  ))
  else $error("pip_fifo: control input unknown");
`endif
`endif

endmodule
