// pip_skid: two-entry pipeline (skid) buffer that cuts every combinational path between its
// input and output sides.
// Input side: i_valid/o_ready/i_data. o_ready is a flop: high while the skid register is empty.
// Output side: o_valid/i_ready/o_data, all flop outputs.
// Latency: an entry accepted at the edge ending cycle t is on o_data in cycle t+1.
// Throughput: one entry per cycle while i_ready is high. When the output register is stalled and
// an input handshake happens, the entry is parked in the skid register and o_ready drops in the
// next cycle; the skid entry moves to the output register when the output is taken.
// Order is preserved. After reset both registers are empty.
module pip_skid #(
    parameter int unsigned WIDTH = 8,
    parameter type         T     = logic [WIDTH-1:0]
) (
    // Clock and reset
    input  logic i_clk,
    input  logic i_rst_n,
    // Input side
    input  logic i_valid,
    output logic o_ready,
    input  T     i_data,
    // Output side
    output logic o_valid,
    input  logic i_ready,
    output T     o_data
);

  if (WIDTH < 1) begin : gen_width_check
    $error("pip_skid: WIDTH must be at least 1");
  end

  logic out_valid_r;
  logic out_valid_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  T     out_data_r;
  T     out_data_nxt;
  T     skid_data_r;
  logic out_load;
  logic skid_load;
  logic in_fire;
  logic out_free;

  assign in_fire  = i_valid && !skid_valid_r;
  // The output register can take a new entry when it is empty or being taken.
  assign out_free = !out_valid_r || i_ready;

  // Output register: loads the skid entry first (it is older), else the input entry.
  always_comb begin
    out_valid_nxt = out_valid_r;
    out_load      = 1'b0;
    out_data_nxt  = i_data;
    if (out_free) begin
      out_valid_nxt = skid_valid_r || in_fire;
      out_load      = skid_valid_r || in_fire;
      out_data_nxt  = skid_valid_r ? skid_data_r : i_data;
    end
  end

  // Skid register: parks an input entry that arrives while the output is stalled. An input
  // handshake implies the skid register is empty, so it never overwrites a parked entry.
  always_comb begin
    skid_valid_nxt = skid_valid_r;
    skid_load      = 1'b0;
    if (out_free) begin
      skid_valid_nxt = 1'b0;
    end else if (in_fire) begin
      skid_valid_nxt = 1'b1;
      skid_load      = 1'b1;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // Data registers, no reset
  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= out_data_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_load) begin
      skid_data_r <= i_data;
    end
  end

  assign o_ready = !skid_valid_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  // Every check is one expression, so the formal proof (dv/formal, the test plan's "Formal")
  // proves these same assertions.
  logic in_hs;
  logic out_hs;
  assign in_hs  = i_valid && o_ready;
  assign out_hs = o_valid && i_ready;

  // Output entry of a stalled cycle, for the hold check in the next cycle.
  logic chk_stall_r;
  T     chk_held_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_stall_r <= 1'b0;
    end else begin
      chk_stall_r <= o_valid && !i_ready;
    end
  end
  always_ff @(posedge i_clk) begin
    if (o_valid && !i_ready) begin
      chk_held_r <= o_data;
    end
  end

  // Watched entry: a checker that follows one accepted entry to its output handshake;
  // chk_pos_r is 1 while an older entry is ahead of it. In simulation the next accepted entry is
  // watched whenever none is; in the formal proof chk_start is free, so every entry can be the
  // watched one, which makes the order check complete.
  logic chk_start;
  logic chk_trk_r;
  logic chk_pos_r;
  T     chk_data_r;
  logic chk_head;  // the watched entry is taken in this cycle
`ifdef FORMAL
  (* anyseq *) logic chk_free;
  assign chk_start = chk_free;
`else
  assign chk_start = 1'b1;
`endif
  assign chk_head = chk_trk_r && out_hs && !chk_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_trk_r <= 1'b0;
      chk_pos_r <= 1'b0;
    end else if (!chk_trk_r) begin
      chk_trk_r <= in_hs && chk_start;
      chk_pos_r <= out_valid_r && !i_ready;
    end else begin
      chk_trk_r <= !chk_head;
      chk_pos_r <= chk_pos_r && !out_hs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!chk_trk_r && in_hs) begin
      chk_data_r <= i_data;
    end
  end

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !chk_stall_r || (o_valid && (o_data == chk_held_r)))
  else $error("pip_skid: output entry dropped or changed while stalled");
  a_skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skid_valid_r || out_valid_r)
  else $error("pip_skid: skid register full while output register empty");
  // The watched entry is held in the output register, or in the skid register behind the
  // output entry, with its data: it is neither lost nor changed.
  a_watch_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !chk_trk_r || (chk_pos_r ? (skid_valid_r && (skid_data_r == chk_data_r)) :
    (out_valid_r && (out_data_r == chk_data_r))))
  else $error("pip_skid: watched entry lost or changed");
  // In order: the watched entry leaves after exactly the entries ahead of it.
  a_data_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !chk_head || (o_data == chk_data_r))
  else $error("pip_skid: entry delivered out of order or changed");
`ifndef FORMAL
  // X check: the formal model is two-valued.
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}))
  else $error("pip_skid: control input unknown");
`endif
`endif

endmodule
