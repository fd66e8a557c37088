// pip_lsu_sdi: segment load deinterleaver, between the load aligner's EG queue and the merge.
// A unit-stride segment load's aligned EGs (memory image) arrive with their position p in the
// block of NF EGs (i_pos) and a block-end flag: block j holds every field's element group j.
// Two block buffers of 8 rows of DB bytes alternate: one fills, the other emits its NF fields,
// field 0 first, one EG per cycle. Layout (LSU specification, "Block layout"): image EG p is
// rotated up by seg_rot(p) bytes and each of its EEW-byte slots is written into the row of its
// field (a write enable per row and byte, one data source per byte); field f is row f, rotated
// down by f * EEW bytes and gathered by a fixed byte selection per (NF, EEW). EGs of one-field
// loads pass through (only while no block is held, which keeps load order).
// Latency: a block's first field leaves in the cycle after its last EG arrived; throughput
// one EG per cycle. Handshakes: valid/pop on both sides (o_in_pop, i_out_pop).
module pip_lsu_sdi
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
  import pip_lsu_seg_pkg::seg_pi_src;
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
  localparam int unsigned NROW = 8;  // rows of a block buffer: fields of NF = 8

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic [     1:0] full_r;  // block buffer holds a complete block
  logic            fp_r;  // block buffer being filled
  logic            ep_r;  // block buffer being emitted
  logic [     2:0] ef_r;  // field being emitted
  logic [DLEN-1:0] row_r                                          [2] [NROW];
  logic [     2:0] nf_r                                           [2];
  logic [     1:0] eew_r                                          [2];

  logic            seg_take;
  logic            pass;
  logic            emit;
  logic            emit_end;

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

  // ---------------------------------------------------------------------------------------
  // Fill: the image EG rotated up by seg_rot(p) bytes; byte b goes into row w_row[b] (its
  // field) of the filling buffer. Bytes of the first block before the body and of the last
  // block after it (prestart and tail segments) are not written and are not taken by the merge.
  // ---------------------------------------------------------------------------------------
  logic [ LG_DB-1:0] w_rot;
  logic [   LG_DB:0] w_ofs;  // DB - rotation: the pair's byte that becomes byte 0
  logic [  DB*3-1:0] w_row;
  logic [2*DLEN-1:0] w_pair;
  logic [  DLEN-1:0] w_data;

  assign w_rot  = seg_rot(i_in_pos, i_in_nf, i_in_eew);
  assign w_row  = seg_rows(i_in_pos, i_in_nf, i_in_eew);
  assign w_ofs  = (LG_DB + 1)'(DB) - (LG_DB + 1)'(w_rot);
  assign w_pair = {i_in_data, i_in_data};
  assign w_data = w_pair[{w_ofs, 3'b000}+:DLEN];

  for (genvar k = 0; k < 2; k++) begin : gen_buf
    always_ff @(posedge i_clk) begin
      if (seg_take && (fp_r == 1'(k))) begin
        nf_r[k]  <= i_in_nf;
        eew_r[k] <= i_in_eew;
      end
    end
    for (genvar r = 0; r < NROW; r++) begin : gen_row
      for (genvar b = 0; b < DB; b++) begin : gen_byte
        always_ff @(posedge i_clk) begin
          if (seg_take && (fp_r == 1'(k)) && (w_row[3*b+:3] == 3'(r))) begin
            row_r[k][r][8*b+:8] <= w_data[8*b+:8];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Emission: row ef of the emitting buffer rotated down by ef * EEW bytes, then the fixed
  // selection of pi per (NF, EEW), NF = 2 .. 8
  // ---------------------------------------------------------------------------------------
  logic [  DLEN-1:0] e_row;
  logic [ LG_DB-1:0] e_rot;
  logic [2*DLEN-1:0] e_pair;
  logic [  DLEN-1:0] e_rd;
  logic [  DLEN-1:0] sel    [8][4];
  logic [  DLEN-1:0] field;

  assign e_row  = row_r[ep_r][ef_r];
  assign e_rot  = LG_DB'({3'b000, ef_r} << eew_r[ep_r]);
  assign e_pair = {e_row, e_row};
  assign e_rd   = e_pair[{1'b0, e_rot, 3'b000}+:DLEN];

  for (genvar n = 1; n < 8; n++) begin : gen_nf
    for (genvar e = 0; e < 4; e++) begin : gen_eew
      for (genvar b = 0; b < DB; b++) begin : gen_byte
        localparam int unsigned SRC = seg_pi_src(b, n, e, 1'b0);
        assign sel[n][e][8*b+:8] = e_rd[8*SRC+:8];
      end
    end
  end
  for (genvar e = 0; e < 4; e++) begin : gen_nf0
    assign sel[0][e] = e_rd;
  end

  assign field       = sel[nf_r[ep_r]][eew_r[ep_r]];
  assign o_out_valid = full_r[ep_r] || pass;
  assign o_out_data  = full_r[ep_r] ? pip_eg_t'(field) : i_in_data;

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

  a_rows_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_take |-> (w_row[2:0] <= i_in_nf) && (w_row[3*DB-1-:3] <= i_in_nf))
  else $error("pip_lsu_sdi: image byte written outside the rows of its fields");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({full_r, fp_r, ep_r}))
  else $error("pip_lsu_sdi: control state unknown");
`endif

endmodule
