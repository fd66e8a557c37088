// pip_lsu_sdi: segment load deinterleaver, between the load aligner's EG queue and the merge.
// A unit-stride segment load's aligned EGs (memory image) arrive with their position in the
// block of NF EGs (i_pos) and a block-end flag: block j holds every field's element group j.
// Two block registers of 8 * DB bytes alternate: one fills (one EG per cycle at i_pos), the
// other emits its NF fields, field 0 first, one EG per cycle: byte b of element e of the
// field is block byte (e * NF) * EEW + b, a fixed selection per (NF, EEW); after each field
// the emitting block shifts down by EEW bytes, so the next field is at field 0's place. EGs of
// one-field loads pass through (only while no block is held, which keeps load order).
// Latency: a block's first field leaves in the cycle after its last EG arrived; throughput
// one EG per cycle. Handshakes: valid/pop on both sides (o_in_pop, i_out_pop).
module pip_lsu_sdi
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Aligned EGs with their block position
    input  logic          i_in_valid,
    input  pip_eg_t       i_in_data,
    input  logic          i_in_seg,      // EG of a segment load
    input  logic    [2:0] i_in_nf,       // fields minus one
    input  logic    [1:0] i_in_eew,
    input  logic    [2:0] i_in_pos,      // position in the block
    input  logic          i_in_blk_end,  // last EG of the block
    output logic          o_in_pop,
    // EGs in field order
    output logic          o_out_valid,
    output pip_eg_t       o_out_data,
    input  logic          i_out_pop
);

  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned BLK_B = 8 * DB;  // bytes of a block register

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic [        1:0] full_r;  // block register holds a complete block
  logic               fp_r;  // block register being filled
  logic               ep_r;  // block register being emitted
  logic [        2:0] ef_r;  // field being emitted
  logic [BLK_B*8-1:0] blk_r                                            [2];
  logic [        2:0] nf_r                                             [2];
  logic [        1:0] eew_r                                            [2];

  logic               seg_take;
  logic               pass;
  logic               emit;
  logic               emit_end;

  assign seg_take = i_in_valid && i_in_seg && !full_r[fp_r];
  assign pass     = i_in_valid && !i_in_seg && (full_r == 2'b00);
  assign emit     = full_r[ep_r] && i_out_pop;
  assign emit_end = emit && (ef_r == nf_r[ep_r]);
  assign o_in_pop = seg_take || (pass && i_out_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 2'b00;
      fp_r   <= 1'b0;
      ep_r   <= 1'b0;
      ef_r   <= '0;
    end else begin
      if (seg_take && i_in_blk_end) begin
        full_r[fp_r] <= 1'b1;
        fp_r         <= !fp_r;
      end
      if (emit_end) begin
        full_r[ep_r] <= 1'b0;
        ep_r         <= !ep_r;
        ef_r         <= '0;
      end else if (emit) begin
        ef_r <= ef_r + 1'b1;
      end
    end
  end

  // Block registers: the filling one takes the EG at its position, the emitting one shifts
  // down by EEW bytes after each field (they are never the same register).
  for (genvar k = 0; k < 2; k++) begin : gen_blk
    always_ff @(posedge i_clk) begin
      if (seg_take && (fp_r == 1'(k))) begin
        blk_r[k][i_in_pos*DLEN+:DLEN] <= i_in_data;
        nf_r[k]                       <= i_in_nf;
        eew_r[k]                      <= i_in_eew;
      end else if (emit && (ep_r == 1'(k))) begin
        blk_r[k] <= blk_r[k] >> (8 << eew_r[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Field 0 of the emitting block: a fixed byte selection per (NF, EEW), NF = 2 .. 8
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // bytes that field 0 takes for no (NF, EEW) pair
  logic [BLK_B*8-1:0] eb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   DLEN-1:0] sel    [8][4];
  logic [   DLEN-1:0] field0;

  assign eb = blk_r[ep_r];

  for (genvar n = 1; n < 8; n++) begin : gen_nf
    for (genvar e = 0; e < 4; e++) begin : gen_eew
      for (genvar b = 0; b < DB; b++) begin : gen_byte
        localparam int unsigned SRC = ((b >> e) * (n + 1) << e) + (b & ((1 << e) - 1));
        assign sel[n][e][8*b+:8] = eb[8*SRC+:8];
      end
    end
  end
  for (genvar e = 0; e < 4; e++) begin : gen_nf0
    assign sel[0][e] = eb[DLEN-1:0];
  end

  assign field0      = sel[nf_r[ep_r]][eew_r[ep_r]];
  assign o_out_valid = full_r[ep_r] || pass;
  assign o_out_data  = full_r[ep_r] ? pip_eg_t'(field0) : i_in_data;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pos_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_take |-> (i_in_pos <= i_in_nf) && (i_in_nf != 3'd0))
  else $error("pip_lsu_sdi: EG position outside its block");

  a_pop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_pop |-> o_out_valid)
  else $error("pip_lsu_sdi: EG popped while none is shown");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({full_r, fp_r, ep_r}))
  else $error("pip_lsu_sdi: control state unknown");
`endif

endmodule
