// pip_seq_elem: element status of one sequencer micro-op (the sequencer specification, section
// "Result stage and byte enables").
// Function: for the micro-op elements e < DLEN_BYTES >> eew: body when lo_c <= e < hi_c, tail
//   when e >= hi_c, prestart below lo_c; active when masking is off or its v0 bit (i_v0sl[e],
//   the micro-op's slice of v0 taken at launch) is set. Outputs per element: new (active body),
//   ones (inactive body with vma, or tail with vta), the FU's ebit (v0 bit, ones or zero) and
//   eact (active body); all zero for the empty micro-op.
// Latency: combinational (alignment stage: the micro-op queue keeps only the v0 slice).
module pip_seq_elem
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
(
    // Micro-op
    input  logic                           i_empty,
    input  logic          [     OFS_W-1:0] i_lo_c,
    input  logic          [     OFS_W-1:0] i_hi_c,
    input  logic                           i_mask_en,
    input  pip_seq_ebit_e                  i_ebit_mode,
    input  logic                           i_vma,
    input  logic                           i_vta,
    // v0 bits of the micro-op's elements
    input  logic          [DLEN_BYTES-1:0] i_v0sl,
    // Element status
    output logic          [DLEN_BYTES-1:0] o_new,
    output logic          [DLEN_BYTES-1:0] o_one,
    output logic          [DLEN_BYTES-1:0] o_bit,
    output logic          [DLEN_BYTES-1:0] o_act
);

  logic [DLEN_BYTES-1:0] body;
  logic [DLEN_BYTES-1:0] tail;
  logic [DLEN_BYTES-1:0] active;

  for (genvar e = 0; e < DLEN_BYTES; e++) begin : gen_el
    assign body[e] = (OFS_W'(e) >= i_lo_c) && (OFS_W'(e) < i_hi_c);
    assign tail[e] = (OFS_W'(e) >= i_hi_c);
  end

  // The empty micro-op has no active element and writes nothing.
  assign active = i_mask_en ? i_v0sl : '1;
  assign o_new = i_empty ? '0 : (body & active);
  assign o_act = i_empty ? '0 : (body & active);
  assign o_one  = i_empty ? '0 : ((body & ~active & {DLEN_BYTES{i_vma}}) |
                                  (tail & {DLEN_BYTES{i_vta}}));

  always_comb begin
    case (i_ebit_mode)
      EBIT_V0:   o_bit = i_v0sl;
      EBIT_ONES: o_bit = '1;
      default:   o_bit = '0;
    endcase
  end

endmodule
