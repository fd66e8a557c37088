// pip_lsu_sil: segment store interleaver, between the store data queue and the span store
// aligner. A unit-stride segment store's data EGs arrive in (j, f) order with their byte
// strobes (body byte of an active element): EG j of field f = 0 .. NF - 1. Two block
// registers of 8 * DB bytes (and strobes) alternate. The filling one shifts down by EEW bytes
// and takes the new field at the place of field NF - 1 of every segment (a fixed selection
// per (NF, EEW)), so after NF fields field f sits at byte f * EEW of each segment: the block
// is the memory image of EG j of every field. The emitting one gives its image EGs from
// position pstart to pend (the span's first and last EG in the first and last block), one per
// cycle, with the store's first/last flags and alignment (lead, trail, o).
// Latency: a block's first image EG is shown in the cycle after its last field arrived;
// throughput one EG per cycle. Handshakes: valid/take on both sides.
module pip_lsu_sil
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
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
    input  logic                  i_out_take,
    output logic                  o_empty
);

  localparam int unsigned DB = DLEN_BYTES;
  localparam int unsigned BLK_B = 8 * DB;

  typedef struct packed {
    logic [2:0]       pstart;
    logic [2:0]       pend;
    logic             fblk;
    logic             lblk;
    logic             lead;
    logic             trail;
    logic [LG_DB-1:0] o;
  } binfo_t;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic   [        1:0] full_r;
  logic                 fp_r;
  logic                 ep_r;
  logic   [        2:0] pos_r;  // image EG being emitted (valid while emitting)
  logic                 pfresh_r;  // the emitting block starts: pos = pstart
  logic   [BLK_B*8-1:0] blk_r                                                   [2];
  logic   [  BLK_B-1:0] bstrb_r                                                 [2];
  binfo_t               bi_r                                                    [2];

  logic                 take;
  logic                 emit;
  logic                 emit_end;
  logic   [        2:0] pos;
  binfo_t               bi_in;

  assign take      = i_in_valid && !full_r[fp_r];
  assign o_in_take = take;
  assign pos       = pfresh_r ? bi_r[ep_r].pstart : pos_r;
  assign emit      = full_r[ep_r] && i_out_take;
  assign emit_end  = emit && (pos == bi_r[ep_r].pend);
  assign o_empty   = (full_r == 2'b00);

  always_comb begin
    bi_in.pstart = i_in_fblk ? i_in_p0 : 3'd0;
    bi_in.pend   = i_in_lblk ? i_in_plast : i_in_nf;
    bi_in.fblk   = i_in_fblk;
    bi_in.lblk   = i_in_lblk;
    bi_in.lead   = i_in_lead;
    bi_in.trail  = i_in_trail;
    bi_in.o      = i_in_o;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r   <= 2'b00;
      fp_r     <= 1'b0;
      ep_r     <= 1'b0;
      pfresh_r <= 1'b1;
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
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) pos_r <= pos + 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Insertion: per block byte, the shifted byte EEW above it, or the new field's byte where
  // the byte is field NF - 1 of a segment (constant tables per (NF, EEW), NF = 2 .. 8)
  // ---------------------------------------------------------------------------------------
  logic [BLK_B*8-1:0] fb;
  logic [  BLK_B-1:0] fs;
  logic [BLK_B*8-1:0] ins_data;
  logic [  BLK_B-1:0] ins_strb;

  assign fb = blk_r[fp_r];
  assign fs = bstrb_r[fp_r];

  for (genvar x = 0; x < BLK_B; x++) begin : gen_ins
    logic [7:0] d_sel[8][4];
    logic       s_sel[8][4];
    for (genvar n = 0; n < 8; n++) begin : gen_nf
      for (genvar e = 0; e < 4; e++) begin : gen_eew
        localparam int unsigned SLOT = x >> e;
        localparam int unsigned EL = SLOT / (n + 1);
        localparam bit INS = (n != 0) && ((SLOT % (n + 1)) == n) && (EL < (DB >> e));
        localparam int unsigned SRC = INS ? ((EL << e) + (x & ((1 << e) - 1))) : 0;
        localparam bit UPV = (x + (1 << e)) < BLK_B;
        localparam int unsigned UP = UPV ? (x + (1 << e)) : 0;
        assign d_sel[n][e] = INS ? i_in_data[8*SRC+:8] : (UPV ? fb[8*UP+:8] : 8'h00);
        assign s_sel[n][e] = INS ? i_in_strb[SRC] : (UPV ? fs[UP] : 1'b0);
      end
    end
    assign ins_data[8*x+:8] = d_sel[i_in_nf][i_in_eew];
    assign ins_strb[x] = s_sel[i_in_nf][i_in_eew];
  end

  for (genvar k = 0; k < 2; k++) begin : gen_blk
    always_ff @(posedge i_clk) begin
      if (take && (fp_r == 1'(k))) begin
        blk_r[k]   <= ins_data;
        bstrb_r[k] <= ins_strb;
        bi_r[k]    <= bi_in;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Emission
  // ---------------------------------------------------------------------------------------
  assign o_out_valid = full_r[ep_r];
  assign o_out_data  = blk_r[ep_r][pos*DLEN+:DLEN];
  assign o_out_strb  = bstrb_r[ep_r][pos*DB+:DB];
  assign o_out_first = bi_r[ep_r].fblk && (pos == bi_r[ep_r].pstart);
  assign o_out_last  = bi_r[ep_r].lblk && (pos == bi_r[ep_r].pend);
  assign o_out_lead  = bi_r[ep_r].lead;
  assign o_out_trail = bi_r[ep_r].trail;
  assign o_out_o     = bi_r[ep_r].o;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> (pos <= bi_r[ep_r].pend))
  else $error("pip_lsu_sil: emission past the block's last image EG");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({full_r, fp_r, ep_r}))
  else $error("pip_lsu_sil: control state unknown");
`endif

endmodule
