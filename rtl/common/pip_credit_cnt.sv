// pip_credit_cnt: credit counter for a downstream resource; resets to CREDITS (all available).
// Take: i_take consumes one credit; legal only while o_avail is high. A credit returned in the
//   same cycle does not make a take legal (no path from i_give to o_avail).
// Give: i_give returns 0 .. 2**GIVE_W-1 credits in one cycle.
// Latency: o_count and o_avail are registered and show a take or give from the next cycle.
// Underflow (take with no credit) and overflow (more than CREDITS) are design errors caught by
// the assertions; the count after such an error is unspecified.
module pip_credit_cnt #(
    parameter  int unsigned CREDITS = 4,
    parameter  int unsigned GIVE_W  = 1,
    localparam int unsigned CNT_W   = $clog2(CREDITS + 1)
) (
    // Clock and reset
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Credit consumption and return
    input  logic              i_take,
    input  logic [GIVE_W-1:0] i_give,
    // Status
    output logic              o_avail,
    output logic [ CNT_W-1:0] o_count
);

  // One extra bit so that overflow is visible to the assertion instead of wrapping.
  localparam int unsigned SUM_W = ((CNT_W > GIVE_W) ? CNT_W : GIVE_W) + 1;
  localparam logic [CNT_W-1:0] CNT_RESET = CNT_W'(CREDITS);
  localparam logic [SUM_W-1:0] SUM_MAX = SUM_W'(CREDITS);

  if (CREDITS < 1) begin : gen_credits_check
    $error("pip_credit_cnt: CREDITS must be at least 1");
  end
  if (GIVE_W < 1) begin : gen_give_w_check
    $error("pip_credit_cnt: GIVE_W must be at least 1");
  end

  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic [SUM_W-1:0] sum;
  logic             avail_r;

  assign sum       = SUM_W'(count_r) + SUM_W'(i_give) - SUM_W'(i_take);
  assign count_nxt = sum[CNT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= CNT_RESET;
      avail_r <= 1'b1;
    end else begin
      count_r <= count_nxt;
      avail_r <= (count_nxt != '0);
    end
  end

  assign o_count = count_r;
  assign o_avail = avail_r;

`ifndef SYNTHESIS
  // Every check is one expression, so the formal proof (dv/formal, the test plan's "Formal")
  // proves these same assertions.
  // Credits held downstream, counted independently of the counter: takes minus gives.
  logic [SUM_W-1:0] chk_out_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_out_r <= '0;
    end else begin
      chk_out_r <= chk_out_r + SUM_W'(i_take) - SUM_W'(i_give);
    end
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take || avail_r)
  else $error("pip_credit_cnt: credit taken with none available");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take && !avail_r) || (sum <= SUM_MAX))
  else $error("pip_credit_cnt: more credits returned than issued");
  // Only meaningful when the counter can represent values above CREDITS.
  if (CREDITS < (2 ** CNT_W) - 1) begin : gen_count_range
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_RESET)
    else $error("pip_credit_cnt: count out of range");
  end
  a_avail_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r == (count_r != '0))
  else $error("pip_credit_cnt: avail flag inconsistent with count");
  // Conservation: available and outstanding credits add up to CREDITS.
  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (SUM_W'(count_r) + chk_out_r) == SUM_MAX)
  else $error("pip_credit_cnt: available plus outstanding credits differ from CREDITS");
`ifndef FORMAL
  // X check: the formal model is two-valued.
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_take, i_give}))
  else $error("pip_credit_cnt: control input unknown");
`endif
`endif

endmodule
