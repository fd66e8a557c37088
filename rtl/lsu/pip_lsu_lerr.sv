// pip_lsu_lerr: bus-error check of loads. Finds the first errored element of an errored read
// beat, group slot or element read: the lowest body element (vstart <= i < issued vl) that the
// transfer carried and that is active (vm = 1 or its v0 bit set), and reports its physical
// byte address. One candidate at a time: the load aligner offers an errored slot (i_cand_*)
// only while o_busy is low and stops its beat stream while o_busy is high. A candidate of a
// masked load waits until v0 is final (the load is the oldest executing instruction,
// i_sb_head); then the element range is formed (one cycle), then the segment and field of its
// first element (two cycles: a segment load counts fields, and a field's mask bit is its
// segment's), and the range is scanned one element per cycle, so a check takes at most
// DLEN_BYTES + 4 cycles after v0 is final. The wait ends: o_busy and o_hold_idx hold the
// load's last op in the merge (pip_lsu_ld), so the load is still in the scoreboard, becomes its
// head once the older instructions (which never wait for it) retire, and its v0 read stays
// live (no younger instruction writes v0) until the check is over. The first active element
// found is the event (o_err_*, in the cycle it is found, from the check registers), before the
// load's last token; a candidate without an active body element reports nothing. Only the
// first reported error of a load is reported (a flag per LIQ entry, cleared when the aligner
// takes the next load of that entry). The LIQ frees an entry only after its load is done,
// which follows the check, so the entry of o_hold_idx stays allocated.
module pip_lsu_lerr
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_pkg::*;
(
    // Clock and reset
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Candidates from the load aligner
    input  logic                  i_cand_valid,
    input  lsu_lcand_t            i_cand,
    output logic                  o_busy,
    output liq_idx_t              o_hold_idx,
    // The aligner took a new load of this LIQ entry
    input  logic                  i_load_valid,
    input  liq_idx_t              i_load_idx,
    // LIQ state, scoreboard head, mask
    input  lsu_snap_t             i_snap      [LIQ_DEPTH],
    input  lsu_span_t             i_span      [LIQ_DEPTH],
    input  lsu_page_t             i_page      [LIQ_DEPTH][2],
    input  pip_sbid_t             i_sb        [LIQ_DEPTH],
    input  pip_sbid_t             i_sb_head,
    input  logic       [VLEN-1:0] i_v0,
    // Bus-error event (registered)
    output logic                  o_err_valid,
    output lsu_berr_t             o_err
);

  localparam int unsigned DB = DLEN_BYTES;

  typedef enum logic [2:0] {
    C_IDLE,   // no candidate
    C_WAIT,   // candidate held until v0 is final (masked load) or dropped (already reported)
    C_RANGE,  // element range of the candidate
    C_DIV,    // segments from vstart to the range's first field
    C_SEG,    // segment index and field of the range's first element
    C_SCAN    // one element per cycle from lo to hi
  } chk_state_e;

  chk_state_e                 st_r;
  lsu_lcand_t                 c_r;
  pip_vl_t                    lo_r;
  pip_vl_t                    hi_r;
  logic       [    LG_DB-1:0] eofs_r;  // beat offset of element lo (element candidates)
  pip_vl_t                    t_r;  // fields from vstart's first field to lo
  pip_vl_t                    q_r;  // segments from vstart to the segment of field lo
  pip_vl_t                    seg_r;  // segment (element) of field lo: its mask bit
  logic       [          2:0] fld_r;  // field of lo in its segment (0 .. nf)
  logic       [LIQ_DEPTH-1:0] rep_r;

  /* verilator lint_off UNUSEDSIGNAL */  // struct view: only some fields are used here
  lsu_snap_t                  sn;
  lsu_span_t                  sp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       v0_final;
  logic                       active;
  logic                       found;
  logic                       scan_end;
  // A segment load counts fields: field t of the body is bytes [t << e, (t + 1) << e) from
  // s_lo, so vs and vl are scaled by NF (f_vs, f_vl). The mask bit of a field is that of its
  // segment: the scan carries the segment index and the field of its current element (seg_r,
  // fld_r), formed once per check from the range's first field by the constant-reciprocal
  // division nf_div (field offsets are below 8 * VLEN / 8, within its exact range) and then
  // counted. A one-field access (nf = 0) has segment = element.
  pip_vl_t                    f_vs;
  pip_vl_t                    f_vl;

  assign sn         = i_snap[c_r.idx];
  assign sp         = i_span[c_r.idx];
  assign o_busy     = st_r != C_IDLE;
  assign o_hold_idx = c_r.idx;
  assign v0_final   = sn.vm || (i_sb_head == i_sb[c_r.idx]);
  assign active     = sn.vm || i_v0[ELEM_W'(seg_r)];
  assign f_vs       = pip_vl_t'(nf_mul(IMG_W'(sn.vstart), sn.nf));
  assign f_vl       = pip_vl_t'(nf_mul(IMG_W'(c_r.vl), sn.nf));
  assign found      = (st_r == C_SCAN) && active && !rep_r[c_r.idx];
  assign scan_end   = found || (lo_r == hi_r);

  // ---------------------------------------------------------------------------------------
  // Element range of a span beat: window bytes [r*DB, r*DB + DB) intersected with the body
  // bytes [s_lo, s_lo + ((vl - vs) << e)); the element of window byte w is vs + ((w - s_lo)
  // >> e). An element candidate names its range (i .. ilast, inside the body).
  // ---------------------------------------------------------------------------------------
  logic    [WIN_W:0] r_lo_w;
  logic    [WIN_W:0] r_hi_w;
  logic    [WIN_W:0] b_lo_w;
  logic    [WIN_W:0] b_hi_w;
  logic    [WIN_W:0] lo_w;
  logic    [WIN_W:0] hi_w;
  logic              has_body;
  logic              r_ne;
  pip_vl_t           r_lo;
  pip_vl_t           r_hi;

  always_comb begin
    r_lo_w   = (WIN_W + 1)'({c_r.r, LG_DB'(0)});
    r_hi_w   = r_lo_w + (WIN_W + 1)'(DB - 1);
    has_body = f_vl > f_vs;
    b_lo_w   = (WIN_W + 1)'(sp.s_lo);
    b_hi_w   = b_lo_w + (WIN_W + 1)'(IMG_W'(f_vl - f_vs) << sn.eew) - 1'b1;
    lo_w     = (r_lo_w > b_lo_w) ? r_lo_w : b_lo_w;
    hi_w     = (r_hi_w < b_hi_w) ? r_hi_w : b_hi_w;
    if (c_r.elem) begin
      r_ne = 1'b1;
      r_lo = c_r.i;
      r_hi = c_r.ilast;
    end else begin
      r_ne = has_body && (lo_w <= hi_w);
      r_lo = f_vs + pip_vl_t'((lo_w - b_lo_w) >> sn.eew);
      r_hi = f_vs + pip_vl_t'((hi_w - b_lo_w) >> sn.eew);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Address of the element found: a span element's window offset picks the page; an element
  // candidate's elements lie in the beat of pa, at the offset eofs_r counted with lo_r.
  // ---------------------------------------------------------------------------------------
  logic [     WIN_W-1:0] f_win;
  logic [AXI_ADDR_W-1:0] f_addr;

  always_comb begin
    f_win = WIN_W'(sp.s_lo) + WIN_W'(IMG_W'(lo_r - f_vs) << sn.eew);
    if (c_r.elem) f_addr = {c_r.pa[AXI_ADDR_W-1:LG_DB], eofs_r};
    else f_addr = {i_page[c_r.idx][f_win[WIN_W-1]].ppn, f_win[PAGE_OFS_W-1:0]};
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r <= C_IDLE;
    end else begin
      case (st_r)
        C_IDLE:  if (i_cand_valid) st_r <= C_WAIT;
        C_WAIT: begin
          if (rep_r[c_r.idx]) st_r <= C_IDLE;
          else if (v0_final) st_r <= C_RANGE;
        end
        C_RANGE: st_r <= r_ne ? C_DIV : C_IDLE;
        C_DIV:   st_r <= C_SEG;
        C_SEG:   st_r <= C_SCAN;
        C_SCAN:  if (scan_end) st_r <= C_IDLE;
        default: st_r <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((st_r == C_IDLE) && i_cand_valid) c_r <= i_cand;
    if (st_r == C_RANGE) begin
      lo_r   <= r_lo;
      hi_r   <= r_hi;
      t_r    <= r_lo - f_vs;
      eofs_r <= c_r.pa[LG_DB-1:0];
    end else if ((st_r == C_SCAN) && !scan_end) begin
      lo_r   <= lo_r + 1'b1;
      eofs_r <= eofs_r + LG_DB'(1 << c_r.ls);
    end
  end

  // Segment and field of the scanned element. An element read (c_r.elem) names its element.
  /* verilator lint_off UNUSEDSIGNAL */  // the quotient is at most t, below VLEN
  logic [PAGE_OFS_W:0] q_div;
  /* verilator lint_on UNUSEDSIGNAL */

  assign q_div = nf_div((PAGE_OFS_W + 1)'(t_r), sn.nf);

  always_ff @(posedge i_clk) begin
    if (st_r == C_DIV) q_r <= pip_vl_t'(q_div);
    if (st_r == C_SEG) begin
      // An element read, or a piece beat of a strided or indexed segment load, names its
      // element (segment) directly; every field of it shares the segment's mask bit.
      seg_r <= c_r.elem ? c_r.i : sn.vstart + q_r;
      fld_r <= c_r.elem ? 3'd0 : 3'(t_r - pip_vl_t'(nf_mul(IMG_W'(q_r), sn.nf)));
    end else if ((st_r == C_SCAN) && !scan_end) begin
      if (fld_r == sn.nf) begin
        seg_r <= seg_r + 1'b1;
        fld_r <= '0;
      end else begin
        fld_r <= fld_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_r <= '0;
    end else begin
      if (i_load_valid) rep_r[i_load_idx] <= 1'b0;
      if (found) rep_r[c_r.idx] <= 1'b1;
    end
  end

  // Event: the element found (combinational from the check registers; pip_lsu_res registers
  // it)
  assign o_err_valid = found;
  always_comb begin
    o_err.valid = found;
    o_err.addr  = f_addr;
    o_err.resp  = c_r.resp;
    o_err.write = 1'b0;
    o_err.idx   = c_r.idx;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cand_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_valid |-> (st_r == C_IDLE))
  else $error("pip_lsu_lerr: candidate offered while a check is in progress");

  a_load_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_valid && o_busy) |-> (i_load_idx != c_r.idx))
  else $error("pip_lsu_lerr: the LIQ entry of a pending check was taken by a new load");

  a_scan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_r == C_SCAN) |->
      (lo_r <= hi_r) && (c_r.elem ? (hi_r < c_r.vl) : ((hi_r < f_vl) && (lo_r >= f_vs))))
  else $error("pip_lsu_lerr: scan outside the body of the load");

  // An element candidate's elements lie in one beat: the last one's offset is below DB.
  a_cand_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cand_valid && i_cand.elem) |-> (i_cand.i <= i_cand.ilast) &&
      ((VL_W + LG_DB)'(i_cand.pa[LG_DB-1:0]) +
       ((VL_W + LG_DB)'(i_cand.ilast - i_cand.i) << i_cand.ls) < (VL_W + LG_DB)'(DB)))
  else $error("pip_lsu_lerr: element candidate not inside one beat");

  a_scan_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_r == C_SCAN) |-> (fld_r <= sn.nf) && (c_r.elem || (seg_r < c_r.vl)))
  else $error("pip_lsu_lerr: scanned field outside its segment or the body");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_cand_valid, st_r}))
  else $error("pip_lsu_lerr: control state unknown");
`endif

endmodule
