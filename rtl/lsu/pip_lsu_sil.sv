// pip_lsu_sil: segment store interleaver, between the store data queue and the span store
// aligner. A unit-stride segment store's data EGs arrive in (j, f) order with their byte
// strobes (body byte of an active element): EG j of field f = 0 .. NF - 1. Two block buffers of
// 8 rows of DB bytes (and strobes) alternate, in the layout of the deinterleaver (LSU
// specification, "Block layout"): field f is gathered by the inverse of pi per (NF, EEW),
// rotated up by f * EEW bytes and written into row f. The emitting buffer gives image EG p of
// the block by reading, per byte, the row of the field that the byte holds, and rotating down
// by seg_rot(p) bytes, from position pstart to pend (the span's first and last EG in the first
// and last block), one per cycle, into the output register, with the store's first/last flags
// and alignment (lead, trail, o), or for the element splitter (elem: strided, indexed).
// Latency: a block's first image EG is shown two cycles after its last field arrived;
// throughput one EG per cycle. Handshakes: valid/take on both sides; o_empty: no block held
// and the output register empty.
module pip_lsu_sil
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
  import pip_lsu_seg_pkg::seg_pi_src;
(
    // Clock and reset
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Field EGs
    input  logic                  i_in_valid,
    input  logic [      DLEN-1:0] i_in_data,
    input  logic [DLEN_BYTES-1:0] i_in_strb,
    input  logic [           2:0] i_in_nf,      // fields minus one
    input  logic [           1:0] i_in_eew,
    input  logic [           2:0] i_in_f,       // field of this EG
    input  logic                  i_in_fblk,    // EG of the store's first block
    input  logic                  i_in_lblk,    // EG of the store's last block
    input  logic [           2:0] i_in_p0,      // first image EG of the first block
    input  logic [           2:0] i_in_plast,   // last image EG of the last block
    input  logic                  i_in_lead,
    input  logic                  i_in_trail,
    input  logic [     LG_DB-1:0] i_in_o,
    input  logic                  i_in_elem,    // a strided or indexed segment store
    output logic                  o_in_take,
    // Image EGs
    output logic                  o_out_valid,
    output logic [      DLEN-1:0] o_out_data,
    output logic [DLEN_BYTES-1:0] o_out_strb,
    output logic                  o_out_first,
    output logic                  o_out_last,
    output logic                  o_out_lead,
    output logic                  o_out_trail,
    output logic [     LG_DB-1:0] o_out_o,
    output logic                  o_out_elem,   // for the element splitter
    input  logic                  i_out_take,
    output logic                  o_empty
);

  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned NROW = 8;  // rows of a block buffer: fields of NF = 8

  typedef struct packed {
    logic [2:0]       nf;
    logic [1:0]       eew;
    logic [2:0]       pstart;
    logic [2:0]       pend;
    logic             fblk;
    logic             lblk;
    logic             lead;
    logic             trail;
    logic [LG_DB-1:0] o;
    logic             elem;
  } binfo_t;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic   [     1:0] full_r;
  logic              fp_r;
  logic              ep_r;
  logic   [     2:0] pos_r;  // image EG being emitted (valid while emitting)
  logic              pfresh_r;  // the emitting block starts: pos = pstart
  logic   [DLEN-1:0] row_r                                                   [2] [NROW];
  logic   [  DB-1:0] rstrb_r                                                 [2] [NROW];
  binfo_t            bi_r                                                    [2];
  logic              ov_r;  // output register holds an image EG

  logic              take;
  logic              emit;
  logic              emit_end;
  logic   [     2:0] pos;
  binfo_t            bi_in;
  binfo_t            eb;

  assign take      = i_in_valid && !full_r[fp_r];
  assign o_in_take = take;
  assign eb        = bi_r[ep_r];
  assign pos       = pfresh_r ? eb.pstart : pos_r;
  // An image EG moves into the output register when that is empty or taken now.
  assign emit      = full_r[ep_r] && (!ov_r || i_out_take);
  assign emit_end  = emit && (pos == eb.pend);
  assign o_empty   = (full_r == 2'b00) && !ov_r;

  always_comb begin
    bi_in.nf     = i_in_nf;
    bi_in.eew    = i_in_eew;
    bi_in.pstart = i_in_fblk ? i_in_p0 : 3'd0;
    bi_in.pend   = i_in_lblk ? i_in_plast : i_in_nf;
    bi_in.fblk   = i_in_fblk;
    bi_in.lblk   = i_in_lblk;
    bi_in.lead   = i_in_lead;
    bi_in.trail  = i_in_trail;
    bi_in.o      = i_in_o;
    bi_in.elem   = i_in_elem;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r   <= 2'b00;
      fp_r     <= 1'b0;
      ep_r     <= 1'b0;
      pfresh_r <= 1'b1;
      ov_r     <= 1'b0;
    end else begin
      if (take && (i_in_f == i_in_nf)) begin
        full_r[fp_r] <= 1'b1;
        fp_r         <= !fp_r;
      end
      if (emit_end) begin
        full_r[ep_r] <= 1'b0;
        ep_r         <= !ep_r;
        pfresh_r     <= 1'b1;
      end else if (emit) begin
        pfresh_r <= 1'b0;
      end
      if (emit) ov_r <= 1'b1;
      else if (i_out_take) ov_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) pos_r <= pos + 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Fill: field f gathered by the inverse of pi (fixed selection per (NF, EEW), NF = 2 .. 8),
  // rotated up by f * EEW bytes, written into row f of the filling buffer.
  // ---------------------------------------------------------------------------------------
  logic [  DLEN-1:0] g_data                                                       [8][4];
  logic [    DB-1:0] g_strb                                                       [8][4];
  logic [  DLEN-1:0] w_gd;
  logic [    DB-1:0] w_gs;
  logic [ LG_DB-1:0] w_rot;
  logic [   LG_DB:0] w_ofs;  // DB - rotation: the pair's byte that becomes byte 0
  logic [2*DLEN-1:0] w_dpair;
  logic [  2*DB-1:0] w_spair;
  logic [  DLEN-1:0] w_data;
  logic [    DB-1:0] w_strb;

  for (genvar n = 1; n < 8; n++) begin : gen_nf
    for (genvar e = 0; e < 4; e++) begin : gen_eew
      for (genvar b = 0; b < DB; b++) begin : gen_byte
        localparam int unsigned SRC = seg_pi_src(b, n, e, 1'b1);
        assign g_data[n][e][8*b+:8] = i_in_data[8*SRC+:8];
        assign g_strb[n][e][b]      = i_in_strb[SRC];
      end
    end
  end
  for (genvar e = 0; e < 4; e++) begin : gen_nf0
    assign g_data[0][e] = i_in_data;
    assign g_strb[0][e] = i_in_strb;
  end

  assign w_gd    = g_data[i_in_nf][i_in_eew];
  assign w_gs    = g_strb[i_in_nf][i_in_eew];
  assign w_rot   = LG_DB'({3'b000, i_in_f} << i_in_eew);
  assign w_ofs   = (LG_DB + 1)'(DB) - (LG_DB + 1)'(w_rot);
  assign w_dpair = {w_gd, w_gd};
  assign w_spair = {w_gs, w_gs};
  assign w_data  = w_dpair[{w_ofs, 3'b000}+:DLEN];
  assign w_strb  = w_spair[w_ofs+:DB];

  for (genvar k = 0; k < 2; k++) begin : gen_buf
    always_ff @(posedge i_clk) begin
      if (take && (fp_r == 1'(k))) bi_r[k] <= bi_in;
    end
    for (genvar r = 0; r < NROW; r++) begin : gen_row
      always_ff @(posedge i_clk) begin
        if (take && (fp_r == 1'(k)) && (i_in_f == 3'(r))) begin
          row_r[k][r]   <= w_data;
          rstrb_r[k][r] <= w_strb;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Emission: per byte the row of the field it holds (seg_rows), rotated down by seg_rot(pos)
  // bytes, into the output register.
  // ---------------------------------------------------------------------------------------
  logic [  DB*3-1:0] e_row;
  logic [ LG_DB-1:0] e_rot;
  logic [  DLEN-1:0] e_rd;
  logic [    DB-1:0] e_rs;
  logic [2*DLEN-1:0] e_dpair;
  logic [  2*DB-1:0] e_spair;
  logic [  DLEN-1:0] out_data_r;
  logic [    DB-1:0] out_strb_r;
  logic              out_first_r;
  logic              out_last_r;
  logic              out_lead_r;
  logic              out_trail_r;
  logic [ LG_DB-1:0] out_o_r;
  logic              out_elem_r;

  assign e_row = seg_rows(pos, eb.nf, eb.eew);
  assign e_rot = seg_rot(pos, eb.nf, eb.eew);

  for (genvar b = 0; b < DB; b++) begin : gen_rd
    assign e_rd[8*b+:8] = row_r[ep_r][e_row[3*b+:3]][8*b+:8];
    assign e_rs[b]      = rstrb_r[ep_r][e_row[3*b+:3]][b];
  end

  assign e_dpair = {e_rd, e_rd};
  assign e_spair = {e_rs, e_rs};

  always_ff @(posedge i_clk) begin
    if (emit) begin
      out_data_r  <= e_dpair[{1'b0, e_rot, 3'b000}+:DLEN];
      out_strb_r  <= e_spair[{1'b0, e_rot}+:DB];
      out_first_r <= eb.fblk && (pos == eb.pstart);
      out_last_r  <= eb.lblk && (pos == eb.pend);
      out_lead_r  <= eb.lead;
      out_trail_r <= eb.trail;
      out_o_r     <= eb.o;
      out_elem_r  <= eb.elem;
    end
  end

  assign o_out_valid = ov_r;
  assign o_out_data  = out_data_r;
  assign o_out_strb  = out_strb_r;
  assign o_out_first = out_first_r;
  assign o_out_last  = out_last_r;
  assign o_out_lead  = out_lead_r;
  assign o_out_trail = out_trail_r;
  assign o_out_o     = out_o_r;
  assign o_out_elem  = out_elem_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_field_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_in_f <= i_in_nf) && (i_in_nf != 3'd0))
  else $error("pip_lsu_sil: field outside the segment");

  a_take_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_take |-> o_out_valid)
  else $error("pip_lsu_sil: image EG taken while none is shown");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r[ep_r] |-> (pos <= eb.pend))
  else $error("pip_lsu_sil: emission past the block's last image EG");

  a_rows_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> (e_row[2:0] <= eb.nf) && (e_row[3*DB-1-:3] <= eb.nf))
  else $error("pip_lsu_sil: image byte read outside the rows of its fields");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({full_r, fp_r, ep_r, ov_r}))
  else $error("pip_lsu_sil: control state unknown");
`endif

endmodule
