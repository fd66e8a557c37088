// pip_perm_fadd: private FP adder of one lane word for the FP reduction engine of the permute
// unit (the PERM specification, "FP reductions: where the operations run").
// Function: i_a + i_c with one rounding in i_rm: one binary64 element, or at i_s32 two binary32
//   elements (element e in bits [32e +: 32]), each only when its bit of i_eact is set
//   (binary64: bit 0). A binary64 core and two binary32 cores (pip_perm_fadd_core); fflags are
//   the OR over the active elements; an inactive element raises nothing and its result bits
//   are don't-care. Widening operands are converted to binary64 before the adder.
// Latency: 4, fixed, fully pipelined, never stalls: i_valid in cycle t gives o_valid in t+4
//   with that operation's result.
// Reset clears the valid flags only.
module pip_perm_fadd
  import pip_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_scan_en = 1'b0,
    // Operation
    input  logic                i_valid,
    input  logic                i_s32,
    input  logic [         1:0] i_eact,
    input  logic [         2:0] i_rm,
    input  logic [        63:0] i_a,
    input  logic [        63:0] i_c,
    // Result, four cycles later
    output logic                o_valid,
    output logic [        63:0] o_data,
    output logic [FFLAGS_W-1:0] o_fflags
);

  localparam int unsigned LATENCY = 4;

  if (FFLAGS_W != 5) begin : gen_flags_check
    $error("pip_perm_fadd: the flags are {NV, DZ, OF, UF, NX}");
  end

  logic        v64;
  logic        v0;
  logic        v1;
  logic        o64;
  logic        o0;
  logic        o1;
  logic [63:0] r64;
  logic [31:0] r0;
  logic [31:0] r1;
  logic [ 4:0] f64;
  logic [ 4:0] f0;
  logic [ 4:0] f1;

  assign v64 = i_valid && !i_s32 && i_eact[0];
  assign v0  = i_valid && i_s32 && i_eact[0];
  assign v1  = i_valid && i_s32 && i_eact[1];

  pip_perm_fadd_core #(
      .P    (53),
      .EXP_W(11)
  ) u_add64 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_valid  (v64),
      .i_rm     (i_rm),
      .i_a      (i_a),
      .i_c      (i_c),
      .o_valid  (o64),
      .o_res    (r64),
      .o_flags  (f64)
  );

  pip_perm_fadd_core #(
      .P    (24),
      .EXP_W(8)
  ) u_add32_0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_valid  (v0),
      .i_rm     (i_rm),
      .i_a      (i_a[31:0]),
      .i_c      (i_c[31:0]),
      .o_valid  (o0),
      .o_res    (r0),
      .o_flags  (f0)
  );

  pip_perm_fadd_core #(
      .P    (24),
      .EXP_W(8)
  ) u_add32_1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_scan_en(i_scan_en),
      .i_valid  (v1),
      .i_rm     (i_rm),
      .i_a      (i_a[63:32]),
      .i_c      (i_c[63:32]),
      .o_valid  (o1),
      .o_res    (r1),
      .o_flags  (f1)
  );

  // Valid and element width travel beside the cores (an operation without active elements
  // still answers).
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] s32_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      s32_r   <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
      s32_r   <= {s32_r[LATENCY-2:0], i_s32};
    end
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_data   = s32_r[LATENCY-1] ? {r1, r0} : r64;
  assign o_fflags = (o64 ? f64 : '0) | (o0 ? f0 : '0) | (o1 ? f1 : '0);

`ifndef SYNTHESIS
  a_cores_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    (o64 || o0 || o1) |-> o_valid)
  else $error("pip_perm_fadd: core result without an operation");
`endif

endmodule : pip_perm_fadd
