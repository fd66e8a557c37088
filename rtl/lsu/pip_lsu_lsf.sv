// pip_lsu_lsf: field stepper of strided and indexed segment loads, in the aligner stage of the
// load beat stream (pip_lsu_lda). Every read data buffer slot of such a load (i_slot, in
// order) carries o_c = min(rem, (DB - p) >> eew) fields of its segment o_seg, starting at image
// field o_t (segment i's fields are image fields [i * NF, (i + 1) * NF)) and at beat offset o_p:
// the slot's recorded offset (i_ofs, the piece's va mod DB) at the segment's first slot, else
// 0. rem counts the fields of the segment not yet placed. i_first marks the load's first slot
// (segment i_svs, image field i_t0). o_end: the slot places the last field of segment
// i_sevl - 1, so it ends the load. Combinational outputs from registers and i_ofs; the state
// advances at the end of each i_slot cycle. No handshake.
module pip_lsu_lsf
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Slot of a strided or indexed segment load in the aligner stage
    input  logic                i_slot,
    input  logic                i_first,  // the load's first slot
    input  pip_vl_t             i_svs,    // the load's first segment (vstart)
    input  pip_vl_t             i_sevl,   // its end segment (evl, exclusive)
    input  pip_vl_t             i_t0,     // its first image field (vstart * NF)
    input  logic    [      2:0] i_nf,     // fields minus one
    input  logic    [      1:0] i_eew,
    input  logic    [LG_DB-1:0] i_ofs,    // the slot's recorded beat offset
    // Fields of the slot
    output pip_vl_t             o_seg,
    output pip_vl_t             o_t,
    output logic    [LG_DB-1:0] o_p,
    output logic    [      3:0] o_c,
    output logic                o_end
);

  localparam int unsigned DB = DLEN_BYTES;

  pip_vl_t           seg_r;  // current segment
  logic    [    3:0] rem_r;  // its fields not yet placed (0: the next slot starts one)
  pip_vl_t           t_r;  // image field of the next field
  logic              snew;
  logic    [    3:0] rem;
  logic    [LG_DB:0] room;
  logic              sdone;

  assign snew  = i_first || (rem_r == '0);
  assign o_seg = i_first ? i_svs : seg_r;
  assign rem   = snew ? 4'({1'b0, i_nf} + 4'd1) : rem_r;
  assign o_t   = i_first ? i_t0 : t_r;
  assign o_p   = snew ? i_ofs : '0;
  assign room  = ((LG_DB + 1)'(LG_DB'(DB - 1) - o_p) >> i_eew) + 1'b1;
  assign o_c   = ((LG_DB + 1)'(rem) < room) ? rem : 4'(room);
  assign sdone = o_c == rem;
  assign o_end = i_slot && sdone && ((o_seg + 1'b1) == i_sevl);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r <= '0;
    end else if (i_slot) begin
      rem_r <= rem - o_c;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_slot) begin
      seg_r <= sdone ? o_seg + 1'b1 : o_seg;
      t_r   <= o_t + pip_vl_t'(o_c);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_slot_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot |-> (o_c != '0) && (o_c <= rem) && (o_seg < i_sevl))
  else $error("pip_lsu_lsf: segment slot without a field or past the load's segments");

  a_first_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_slot && i_first) |-> (rem_r == '0))
  else $error("pip_lsu_lsf: a load's first slot while a segment is not complete");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_slot, rem_r}))
  else $error("pip_lsu_lsf: control state unknown");
`endif

endmodule
