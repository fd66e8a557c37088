// pip_sched_range: VRF word range of one operand of an issued instruction.
//
// In-order operand: lo is the first word of the register group, hi the word holding element
// vl-1 at the operand's EEW (mask layout: one bit per element), clamped to the group; the range
// is empty (o_valid low) when vl = 0 or vstart >= vl. lo does not follow vstart: a single
// operand (vmv.s.x, vfmv.s.f) accesses element 0 whatever vstart is. Out-of-order operand
// (i_nonseq): the whole register group, valid whenever the operand is used, also with an empty
// body. Group size: one register for mask layouts and fractional EMUL, else EMUL registers.
// A segment access (i_nf = fields - 1) covers its nf + 1 field groups, one contiguous range:
// hi lies in the last field group (nf groups above the first).
// A shift, one small compare and one VRF_WORD_W-bit add: no multiply or divide.
// Latency: combinational. i_clk, i_rst_n and i_check serve the assertions only.
module pip_sched_range
  import pip_cfg_pkg::*, pip_pkg::*;
(
    // Clock and reset (assertions only)
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_check,   // the outputs are used in this cycle
    // Operand description
    input  logic              i_used,    // the instruction reads or writes this operand
    input  logic              i_nonseq,  // accessed out of element order
    input  logic        [4:0] i_reg,     // first register of the group
    input  logic        [1:0] i_eew,     // log2 of the element width in bytes
    input  logic              i_mask,    // mask layout
    input  logic signed [3:0] i_emul,    // log2 EMUL, -3 .. 3
    input  logic        [2:0] i_nf,      // segment fields minus one (0: one group)
    // Body of the instruction
    input  pip_vl_t           i_vstart,
    input  pip_vl_t           i_vl,
    // Range
    output logic              o_valid,
    output pip_word_t         o_lo,
    output pip_word_t         o_hi
);

  localparam int unsigned EGS_W = $clog2(EGS_PER_REG);  // 0 when one EG per register
  localparam int unsigned DLEN_BYTES_W = $clog2(DLEN_BYTES);
  localparam int unsigned DLEN_W = $clog2(DLEN);
  localparam int unsigned GRP_W = $clog2(EGS_PER_REG * 8);  // group offset, 8 registers max
  localparam int unsigned SHL_W = VL_W + 3;  // element index times 8 bytes
  localparam int unsigned OFS_W = SHL_W - DLEN_BYTES_W;  // unclamped EG offset

  if ((1 << EGS_W) != EGS_PER_REG) begin : gen_egs_check
    $error("pip_sched_range: EGS_PER_REG must be a power of two");
  end
  if ((1 << DLEN_BYTES_W) != DLEN_BYTES || DLEN_BYTES < 8) begin : gen_dlen_check
    $error("pip_sched_range: DLEN_BYTES must be a power of two of at least 8");
  end
  if (OFS_W < GRP_W) begin : gen_ofs_check
    $error("pip_sched_range: offset width smaller than the group width");
  end

  logic                   body_empty;
  pip_vl_t                last_elem;
  logic    [   GRP_W-1:0] grp_last;  // offset of the group's last word
  logic    [   OFS_W-1:0] ofs_last;
  logic    [   GRP_W-1:0] ofs_hi;
  logic    [VRF_WORD_W:0] base;
  logic    [VRF_WORD_W:0] hi_sum;

  // Body [vstart, vl) empty: also covers vl = 0.
  assign body_empty = (i_vstart >= i_vl);
  assign last_elem  = i_vl - pip_vl_t'(1);

  // Last word offset of the register group (words per group minus one).
  always_comb begin
    if (i_mask || i_emul < 0) begin
      grp_last = GRP_W'(EGS_PER_REG - 1);
    end else begin
      grp_last = GRP_W'((EGS_PER_REG << i_emul[1:0]) - 1);
    end
  end

  // EG offset of an element index: byte offset >> log2(DLEN_BYTES), or bit index >> log2(DLEN).
  function automatic logic [OFS_W-1:0] eg_offset(pip_vl_t elem, logic [1:0] eew, logic mask);
    logic [SHL_W-1:0] bytes;
    bytes = SHL_W'(elem) << eew;
    if (mask) begin
      return OFS_W'(elem >> DLEN_W);
    end
    return OFS_W'(bytes >> DLEN_BYTES_W);
  endfunction

  assign ofs_last = eg_offset(last_elem, i_eew, i_mask);

  // Clamp to the group, so that a range never leaves its register group. Out-of-order
  // operands cover the whole group.
  always_comb begin
    if (i_nonseq) begin
      ofs_hi = grp_last;
    end else begin
      ofs_hi = (ofs_last > OFS_W'(grp_last)) ? grp_last : ofs_last[GRP_W-1:0];
    end
  end

  // lo is the group's first word for every operand: the words below the one holding element
  // vstart are either not accessed (the pointer passes them at the first access) or, for a
  // single operand, hold element 0, which the instruction accesses whatever vstart is.
  logic [VRF_WORD_W:0] fld_ofs;  // words of the field groups below the last one

  always_comb begin
    if (i_mask || i_emul <= 0) fld_ofs = (VRF_WORD_W + 1)'(i_nf) << EGS_W;
    else fld_ofs = (VRF_WORD_W + 1)'(i_nf) << (EGS_W + int'(i_emul[1:0]));
  end

  assign base    = (VRF_WORD_W + 1)'(i_reg) << EGS_W;
  assign hi_sum  = base + fld_ofs + (VRF_WORD_W + 1)'(ofs_hi);

  assign o_valid = i_used && (i_nonseq || !body_empty);
  assign o_lo    = base[VRF_WORD_W-1:0];
  assign o_hi    = hi_sum[VRF_WORD_W-1:0];

`ifndef SYNTHESIS
  // A legal instruction's register group lies inside the VRF.
  a_range_in_vrf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_check && o_valid) |-> !(base[VRF_WORD_W] || hi_sum[VRF_WORD_W]))
  else $error("pip_sched_range: register group extends past the last VRF word");
  a_range_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_check && o_valid) |-> (o_lo <= o_hi))
  else $error("pip_sched_range: range with lo > hi");
  a_emul_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_check && i_used) |-> (i_emul >= -3 && i_emul <= 3))
  else $error("pip_sched_range: EMUL out of range");
`endif

endmodule
