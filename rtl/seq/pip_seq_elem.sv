// pip_seq_elem: element status of one sequencer micro-op (the sequencer specification, section
// "Result stage and byte enables").
// Function: for the micro-op elements e < DLEN_BYTES >> eew (index k*EPE + e): body when
//   lo_c <= e < hi_c, tail when e >= hi_c, prestart below lo_c; active when masking is off or
//   its v0 bit is set. Outputs per element: new (active body), ones (inactive body with vma,
//   or tail with vta), the FU's ebit (v0 bit, ones or zero) and eact (active body).
// Latency: combinational (launch cycle of the hazard stage).
module pip_seq_elem
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
(
    // Micro-op
    input  logic          [           1:0] i_eew,
    input  logic          [   UOP_K_W-1:0] i_k,
    input  logic          [     OFS_W-1:0] i_lo_c,
    input  logic          [     OFS_W-1:0] i_hi_c,
    input  logic                           i_mask_en,
    input  pip_seq_ebit_e                  i_ebit_mode,
    input  logic                           i_vma,
    input  logic                           i_vta,
    // Flop copy of v0
    input  logic          [      VLEN-1:0] i_v0,
    // Element status
    output logic          [DLEN_BYTES-1:0] o_new,
    output logic          [DLEN_BYTES-1:0] o_one,
    output logic          [DLEN_BYTES-1:0] o_bit,
    output logic          [DLEN_BYTES-1:0] o_act
);

  logic [           3:0][DLEN_BYTES-1:0] v0_eew;
  logic [DLEN_BYTES-1:0]                 v0_sl;
  logic [DLEN_BYTES-1:0]                 body;
  logic [DLEN_BYTES-1:0]                 tail;
  logic [DLEN_BYTES-1:0]                 active;

  // v0 bits [k*EPE +: EPE] at each element width; EPE = DLEN_BYTES >> s.
  for (genvar s = 0; s < 4; s++) begin : gen_v0
    localparam int unsigned EPE = DLEN_BYTES >> s;
    logic [VLEN/EPE-1:0][EPE-1:0] view;
    assign view = i_v0;
    if (s == 0) begin : gen_full
      assign v0_eew[s] = view[i_k];
    end else begin : gen_part
      assign v0_eew[s] = {{(DLEN_BYTES - EPE) {1'b0}}, view[i_k]};
    end
  end
  assign v0_sl = v0_eew[i_eew];

  for (genvar e = 0; e < DLEN_BYTES; e++) begin : gen_el
    assign body[e] = (OFS_W'(e) >= i_lo_c) && (OFS_W'(e) < i_hi_c);
    assign tail[e] = (OFS_W'(e) >= i_hi_c);
  end

  assign active = i_mask_en ? v0_sl : '1;
  assign o_new  = body & active;
  assign o_act  = body & active;
  assign o_one  = (body & ~active & {DLEN_BYTES{i_vma}}) | (tail & {DLEN_BYTES{i_vta}});

  always_comb begin
    case (i_ebit_mode)
      EBIT_V0:   o_bit = v0_sl;
      EBIT_ONES: o_bit = '1;
      default:   o_bit = '0;
    endcase
  end

endmodule
