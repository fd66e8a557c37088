// pip_perm_fred_units: execution stage of the FP reduction engine (the PERM specification,
// "Datapaths", FP reductions, "Engine").
// Function: takes the row that pip_perm_fred decided in the previous cycle (registered select
//   codes, pip_fred_row_t), selects its operands from the partials (held here), the units'
//   returning result, the registered head operands, vs1[0] and the accumulator, and drives
//   NLANES private adders (pip_perm_fadd) or comparators (pip_perm_fcmp). Widening operands
//   arrive converted to binary64.
//   The partials are written here too: the returning result or the registered leaf, as the
//   row says. The only logic between a register and a unit's first stage is the operand
//   multiplexer with registered selects.
// Latency: the adders answer 4 cycles and the comparators 1 cycle after the row's
//   execution cycle (o_rsp, o_rsp_fl in that cycle); the engine issues the row that uses a
//   result in the cycle the result returns. No handshake: the units never stall.
module pip_perm_fred_units
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_en = 1'b0,
    // Row of this cycle (registered in pip_perm_fred) and the instruction's controls
    input pip_fred_row_t i_x,
    input logic [2:0] i_frm,
    input logic i_mm,  // min / max on the comparators, else sums
    input logic i_max,
    // Operand sources held in pip_perm_fred
    input pip_eg_t i_pre_a,
    input pip_eg_t i_pre_c,
    input logic [63:0] i_s1,
    input logic [63:0] i_acc,
    // Returning result of the units and its flags (OR over the answering lane words)
    output pip_eg_t o_rsp,
    output logic [FFLAGS_W-1:0] o_rsp_fl,
    output logic o_rsp_valid
);

  // ---------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------
  logic    [NLANES-1:0]               add_valid;
  pip_eg_t                            add_data;
  logic    [NLANES-1:0][FFLAGS_W-1:0] add_fl;
  logic    [NLANES-1:0]               cmp_valid;
  pip_eg_t                            cmp_data;
  logic    [NLANES-1:0][FFLAGS_W-1:0] cmp_fl;

  always_comb begin
    o_rsp       = '0;
    o_rsp_fl    = '0;
    o_rsp_valid = 1'b0;
    for (int unsigned l = 0; l < NLANES; l++) begin
      o_rsp[l] = i_mm ? cmp_data[l] : add_data[l];
      if (i_mm ? cmp_valid[l] : add_valid[l]) begin
        o_rsp_fl |= i_mm ? cmp_fl[l] : add_fl[l];
        o_rsp_valid = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Partials per level: each level's register loads on its own clock gate (pip_icg) enabled by
  // its store condition (one gate per bank instead of a multiplexer per bit).
  // ---------------------------------------------------------------------------------------
  pip_eg_t hold_r[J_W];

  for (genvar k = 0; k < J_W; k++) begin : gen_hold
    logic    hold_en;
    logic    hold_clk;
    pip_eg_t hold_q;  // this level's register

    assign hold_en = i_x.st_oh[k] || (i_x.st_pre && (k == 0));

    pip_icg u_icg_hold (
        .i_clk    (i_clk),
        .i_en     (hold_en),
        .i_test_en(i_scan_en),
        .o_clk    (hold_clk)
    );

    always_ff @(posedge hold_clk) begin
      hold_q <= i_x.st_oh[k] ? o_rsp : i_pre_c;
    end

    assign hold_r[k] = hold_q;
  end

  // ---------------------------------------------------------------------------------------
  // Operand multiplexer (selects from the row register)
  // ---------------------------------------------------------------------------------------
  pip_eg_t hold_a;
  pip_eg_t hold_c;
  pip_eg_t x;  // vector the lane and word steps continue from
  pip_eg_t x_perm;  // lane step partner: x lane word l + NLANES >> (lvl + 1)
  pip_eg_t op_a;
  pip_eg_t op_c;

  always_comb begin
    hold_a = '0;
    hold_c = '0;
    for (int unsigned k = 0; k < J_W; k++) begin
      if (i_x.ha_oh[k]) hold_a |= hold_r[k];
      if (i_x.hc_oh[k]) hold_c |= hold_r[k];
    end
    x = i_x.x_hold ? hold_c : o_rsp;
    x_perm = x;
    for (int unsigned s = 0; s < NL_L2; s++) begin
      if (32'(i_x.lvl) == s) begin
        for (int unsigned l = 0; l < NLANES; l++) x_perm[l] = x[(l+(NLANES>>(s+1)))%NLANES];
      end
    end
  end

  always_comb begin
    case (i_x.a_sel)
      FA_HOLD: op_a = hold_a;
      FA_X:    op_a = x;
      FA_XLO: begin
        op_a    = '0;
        op_a[0] = 64'(x[0][31:0]);
      end
      FA_S1: begin
        op_a    = '0;
        op_a[0] = i_s1;
      end
      default: op_a = i_pre_a;
    endcase
  end

  always_comb begin
    case (i_x.c_sel)
      FC_RSP:   op_c = o_rsp;
      FC_HOLD:  op_c = hold_c;
      FC_PRE:   op_c = i_pre_c;
      FC_XPERM: op_c = x_perm;
      FC_XHI: begin
        op_c    = '0;
        op_c[0] = 64'(x[0][63:32]);
      end
      default: begin
        op_c    = '0;
        op_c[0] = i_acc;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Units: lane word l on unit l
  // ---------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_unit
    pip_perm_fadd u_add (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_scan_en(i_scan_en),
        .i_valid  (i_x.valid && i_x.act[l] && !i_mm),
        .i_s32    (i_x.s32),
        .i_eact   (i_x.eact),
        .i_rm     (i_frm),
        .i_a      (op_a[l]),
        .i_c      (op_c[l]),
        .o_valid  (add_valid[l]),
        .o_data   (add_data[l]),
        .o_fflags (add_fl[l])
    );

    pip_perm_fcmp u_cmp (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_scan_en(i_scan_en),
        .i_valid  (i_x.valid && i_x.act[l] && i_mm),
        .i_max    (i_max),
        .i_sew32  (i_x.s32),
        .i_eact   (i_x.eact),
        .i_a      (op_a[l]),
        .i_b      (op_c[l]),
        .o_valid  (cmp_valid[l]),
        .o_data   (cmp_data[l]),
        .o_fflags (cmp_fl[l])
    );
  end

`ifndef SYNTHESIS
  a_hold_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_x.valid |-> $onehot0(
      i_x.ha_oh
  ) && $onehot0(
      i_x.hc_oh
  ))
  else $error("pip_perm_fred_units: more than one partial selected");
  a_store_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(
      i_x.st_oh
  ) && !(i_x.st_pre && i_x.st_oh[0]))
  else $error("pip_perm_fred_units: more than one value for a level");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {i_x.valid, i_x.st_oh, i_x.st_pre, i_x.acc_upd}
  ))
  else $error("pip_perm_fred_units: control unknown");
`endif

endmodule : pip_perm_fred_units
