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
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )))
  else $error("pip_skid: output entry dropped or changed while stalled");
  a_skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("pip_skid: skid register full while output register empty");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}))
  else $error("pip_skid: control input unknown");
`endif

endmodule
