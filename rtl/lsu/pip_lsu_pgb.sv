// pip_lsu_pgb: first element (segment) on page 1 of a span access that touches two pages, for
// the resolution step of pip_lsu_fe. With q = (4096 - s_lo) >> eew, the fields left on page 0,
// and NF = nf + 1 fields per segment: o_fl = vstart + floor(q / NF), the first segment with a
// field on page 1, and o_ce = vstart + ceil(q / NF), the first segment with no field on page 0
// (both vstart + q for a one-field access). floor is nf_div of pip_lsu_pkg (shifts, or a
// multiplication by a constant reciprocal), ceil adds one when floor * NF != q. No divider.
// Latency: three registered steps (q; floor; both sums), each loaded while i_en is high. The
// outputs belong to inputs that were held for the three cycles before; the caller waits for
// that (pip_lsu_fe counts the cycles its entry has been ready at the resolution pointer).
// No handshake; datapath registers only.
module pip_lsu_pgb
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset (the reset only qualifies the assertions: no register is reset)
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Step enable and the entry's fields (held while the steps run)
    input  logic                     i_en,
    input  logic    [PAGE_OFS_W-1:0] i_s_lo,
    input  logic    [           1:0] i_eew,
    input  logic    [           2:0] i_nf,
    input  pip_vl_t                  i_vstart,
    // First segment with a field on page 1, first segment with no field on page 0
    output logic    [      VL_W+3:0] o_fl,
    output logic    [      VL_W+3:0] o_ce
);

  localparam int unsigned Q_W = PAGE_OFS_W + 1;
  localparam int unsigned IB_W = VL_W + 4;  // element index of the page boundary (IMG_W + 1)

  logic [  Q_W-1:0] q_r;
  logic [IMG_W-1:0] q2_r;  // q, as far as the ceil test compares it
  // The quotient is below VLEN when the span touches two pages (the span holds at most VLEN
  // bytes), so its top bits are not used at every configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  Q_W-1:0] fl0_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ IB_W-1:0] fl_r;
  logic [ IB_W-1:0] ce_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      q_r   <= Q_W'((Q_W'(1 << PAGE_OFS_W) - Q_W'(i_s_lo)) >> i_eew);
      fl0_r <= nf_div(q_r, i_nf);
      q2_r  <= IMG_W'(q_r);
      fl_r  <= IB_W'(i_vstart) + IB_W'(fl0_r);
      ce_r  <= IB_W'(i_vstart) + IB_W'(fl0_r) + IB_W'(nf_mul(IMG_W'(fl0_r), i_nf) != q2_r);
    end
  end

  assign o_fl = fl_r;
  assign o_ce = ce_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (IB_W != IMG_W + 1) begin : gen_width_check
    $error("pip_lsu_pgb: IB_W must be IMG_W + 1");
  end

  // fl_r and ce_r are loaded together from one quotient: ceil is floor or floor + 1.
  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= 1'b0;
    else if (i_en) loaded_r <= 1'b1;
  end

  a_ce_above_fl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded_r |-> (ce_r == fl_r) || (ce_r == fl_r + 1'b1))
  else $error("pip_lsu_pgb: ceil and floor differ by more than one");
`endif

endmodule
