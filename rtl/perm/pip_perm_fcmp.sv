// pip_perm_fcmp: FP minimum / maximum of one 64-bit lane word for the FP reduction tree of the
// permute unit (the PERM specification, "Datapaths", FP reductions).
// Function: per element slot (one binary64, or two binary32 at i_sew32) the RISC-V fmin/fmax:
//   -0 is below +0; a NaN operand yields the other operand; two NaNs yield the canonical NaN;
//   a signalling NaN operand of an active slot raises NV (flag bit 4).
// Latency: one cycle (result registered); one operation per cycle, never stalls.
// Reset clears the valid flag only; the result register loads on a clock gate (pip_icg)
//   enabled by i_valid; i_scan_en opens it.
module pip_perm_fcmp
  import pip_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_scan_en = 1'b0,
    // Operation
    input  logic                i_valid,
    input  logic                i_max,             // maximum, else minimum
    input  logic                i_sew32,           // two binary32 slots, else one binary64
    input  logic [         1:0] i_eact,            // active slots
    input  logic [        63:0] i_a,
    input  logic [        63:0] i_b,
    // Result, one cycle later
    output logic                o_valid,
    output logic [        63:0] o_data,
    output logic [FFLAGS_W-1:0] o_fflags
);

  localparam logic [31:0] CNAN32 = 32'h7fc0_0000;
  localparam logic [63:0] CNAN64 = 64'h7ff8_0000_0000_0000;
  localparam int unsigned NV_BIT = 4;

  // One slot (binary32 in bits [31:0] at s32, else binary64): {NV, result}.
  function automatic logic [64:0] f_minmax(input logic [63:0] a, input logic [63:0] b,
                                           input logic mx, input logic s32);
    logic [63:0] r;
    logic        nv;
    logic        a_nan;
    logic        b_nan;
    logic        a_snan;
    logic        b_snan;
    logic        a_lt;
    logic        sa;
    logic        sb;
    logic [62:0] ma;
    logic [62:0] mb;
    if (s32) begin
      a_nan  = (a[30:23] == 8'hff) && (a[22:0] != '0);
      b_nan  = (b[30:23] == 8'hff) && (b[22:0] != '0);
      a_snan = a_nan && !a[22];
      b_snan = b_nan && !b[22];
      sa     = a[31];
      sb     = b[31];
      ma     = 63'(a[30:0]);
      mb     = 63'(b[30:0]);
    end else begin
      a_nan  = (a[62:52] == 11'h7ff) && (a[51:0] != '0);
      b_nan  = (b[62:52] == 11'h7ff) && (b[51:0] != '0);
      a_snan = a_nan && !a[51];
      b_snan = b_nan && !b[51];
      sa     = a[63];
      sb     = b[63];
      ma     = a[62:0];
      mb     = b[62:0];
    end
    // Total order of sign and magnitude: -0 below +0
    if (sa != sb) a_lt = sa;
    else if (!sa) a_lt = (ma < mb);
    else a_lt = (ma > mb);
    nv = a_snan || b_snan;
    if (a_nan && b_nan) r = s32 ? 64'(CNAN32) : CNAN64;
    else if (a_nan) r = b;
    else if (b_nan) r = a;
    else if (mx) r = a_lt ? b : a;
    else r = a_lt ? a : b;
    if (s32) r = 64'(r[31:0]);
    return {nv, r};
  endfunction

  logic [64:0] s0;
  // Slot 1 is binary32: its result sits in bits [31:0].
  /* verilator lint_off UNUSEDSIGNAL */
  logic [64:0] s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [63:0] res;
  logic        nv_any;

  assign s0 = f_minmax(i_a, i_b, i_max, i_sew32);
  assign s1 = f_minmax({32'h0, i_a[63:32]}, {32'h0, i_b[63:32]}, i_max, 1'b1);
  assign res = i_sew32 ? {s1[31:0], s0[31:0]} : s0[63:0];
  assign nv_any = (i_eact[0] && s0[64]) || (i_sew32 && i_eact[1] && s1[64]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= i_valid;
  end

  logic res_clk;

  pip_icg u_icg_res (
      .i_clk    (i_clk),
      .i_en     (i_valid),
      .i_test_en(i_scan_en),
      .o_clk    (res_clk)
  );

  always_ff @(posedge res_clk) begin
    o_data   <= res;
    o_fflags <= FFLAGS_W'(nv_any) << NV_BIT;
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(o_valid))
  else $error("pip_perm_fcmp: control unknown");
`endif

endmodule : pip_perm_fcmp
