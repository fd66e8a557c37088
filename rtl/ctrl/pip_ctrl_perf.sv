// pip_ctrl_perf: performance counters of the control block.
// Nineteen 64-bit counters: instructions retired, EG writes, the six stall causes of
//   pip_stall_t, bank conflicts, eight read-latency buckets, gated lane-cycles and gated
//   unit-cycles (register map order, which is also the bit order of o_wrap).
// Latency: the events at the inputs in cycle t are registered as per-counter increments in
//   t+1 and added at the end of t+1 when i_cnt_en is high in t+1, so a counter shows them from
//   t+2. i_cnt_clr (one-cycle pulse) zeroes every counter at the end of its cycle; it takes
//   precedence over the increment of that cycle (whose events are lost).
// o_wrap[k] pulses in the cycle after counter k wrapped from all ones to zero.
// Read-latency buckets (i_rd_lat in cycles): [0,16) [16,32) [32,64) [64,96) [96,128)
//   [128,192) [192,256) [256, max]; one bucket counts per i_rd_lat_valid pulse.
module pip_ctrl_perf
  import pip_cfg_pkg::*;
  import pip_pkg::*;
#(
    parameter  int unsigned RD_LAT_W = 10,
    localparam int unsigned RQ_CNT_W = $clog2(NRQ + 1),
    localparam int unsigned NSTALL   = 6,
    localparam int unsigned NBUCKETS = 8,
    localparam int unsigned NCNT     = NSTALL + NBUCKETS + 5,
    localparam int unsigned CNT_W    = 64,
    localparam int unsigned LG_CNT_W = $clog2(NLANES + 1),
    localparam int unsigned UG_CNT_W = $clog2(NLANES * 4 + 1)
) (
    // Clock and reset
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Control (CNT_CTRL register)
    input  logic                      i_cnt_en,
    input  logic                      i_cnt_clr,
    // Events
    input  logic                      i_retire_valid,
    input  pip_wprog_t                i_wprog            [    NWCH],
    input  pip_stall_t                i_stall,
    input  logic       [RQ_CNT_W-1:0] i_bank_conflict_cnt,
    input  logic                      i_rd_lat_valid,
    input  logic       [RD_LAT_W-1:0] i_rd_lat,
    // Clock gates closed in this cycle: lanes, and cluster units (four per lane)
    input  logic       [LG_CNT_W-1:0] i_lane_gated_cnt,
    input  logic       [UG_CNT_W-1:0] i_unit_gated_cnt,
    // Counter values (registered)
    output logic       [   CNT_W-1:0] o_insn_retired,
    output logic       [   CNT_W-1:0] o_eg_writes,
    output logic       [   CNT_W-1:0] o_stall_cnt        [  NSTALL],
    output logic       [   CNT_W-1:0] o_bank_conflicts,
    output logic       [   CNT_W-1:0] o_rd_lat_hist      [NBUCKETS],
    output logic       [   CNT_W-1:0] o_lane_gated,
    output logic       [   CNT_W-1:0] o_unit_gated,
    // Wrap events, one bit per counter in register map order (registered)
    output logic       [    NCNT-1:0] o_wrap
);

  localparam int unsigned CNT_INSN = 0;
  localparam int unsigned CNT_EG = 1;
  localparam int unsigned CNT_STALL = 2;  // first of NSTALL
  localparam int unsigned CNT_BANK = CNT_STALL + NSTALL;
  localparam int unsigned CNT_HIST = CNT_BANK + 1;  // first of NBUCKETS
  localparam int unsigned CNT_LANE_CG = CNT_HIST + NBUCKETS;
  localparam int unsigned CNT_UNIT_CG = CNT_LANE_CG + 1;
  localparam int unsigned EG_CNT_W = $clog2(NWCH + 1);
  localparam int unsigned INC_W0 = (RQ_CNT_W > EG_CNT_W) ? RQ_CNT_W : EG_CNT_W;
  localparam int unsigned INC_W = (UG_CNT_W > INC_W0) ? UG_CNT_W : INC_W0;
  // Lower bound of each read-latency bucket; bucket b holds [LAT_LO[b], LAT_LO[b+1]).
  localparam int unsigned LAT_LO[NBUCKETS] = '{0, 16, 32, 64, 96, 128, 192, 256};

  if (RD_LAT_W < 9 || RD_LAT_W > 16) begin : gen_lat_check
    $error("pip_ctrl_perf: RD_LAT_W must hold the bucket bound 256 and at most 16 bits");
  end
  if (NCNT != 19) begin : gen_cnt_check
    $error("pip_ctrl_perf: the register map has 19 counters");
  end

  // ---------------------------------------------------------------------------------------
  // Event stage: per-counter increments of the cycle, registered
  // ---------------------------------------------------------------------------------------
  logic [    NWCH-1:0]            eg_write;
  logic [EG_CNT_W-1:0]            eg_write_cnt;
  logic [  NSTALL-1:0]            stall_vec;
  logic [NBUCKETS-1:0]            bucket_hit;
  logic [    NCNT-1:0][INC_W-1:0] inc_nxt;
  logic [    NCNT-1:0][INC_W-1:0] inc_r;

  for (genvar c = 0; c < NWCH; c++) begin : gen_eg_write
    assign eg_write[c] = i_wprog[c].valid && i_wprog[c].we;
  end

  pip_popcount #(
      .WIDTH(NWCH)
  ) u_eg_write_cnt (
      .i_data (eg_write),
      .o_count(eg_write_cnt)
  );

  // Stall causes in register map order.
  assign stall_vec = {
    i_stall.war_waw_wait,
    i_stall.raw_wait,
    i_stall.sb_full,
    i_stall.unit_busy,
    i_stall.not_committed,
    i_stall.ib_empty
  };

  // Bucket bounds are constants: each hit is two constant comparisons.
  for (genvar b = 0; b < NBUCKETS; b++) begin : gen_bucket
    if (b == 0) begin : gen_first
      assign bucket_hit[b] = i_rd_lat_valid && (i_rd_lat < RD_LAT_W'(LAT_LO[b+1]));
    end else if (b == NBUCKETS - 1) begin : gen_last
      assign bucket_hit[b] = i_rd_lat_valid && (i_rd_lat >= RD_LAT_W'(LAT_LO[b]));
    end else begin : gen_mid
      assign bucket_hit[b] = i_rd_lat_valid && (i_rd_lat >= RD_LAT_W'(LAT_LO[b]))
          && (i_rd_lat < RD_LAT_W'(LAT_LO[b+1]));
    end
  end

  always_comb begin
    inc_nxt           = '0;
    inc_nxt[CNT_INSN] = INC_W'(i_retire_valid);
    inc_nxt[CNT_EG]   = INC_W'(eg_write_cnt);
    for (int unsigned s = 0; s < NSTALL; s++) begin
      inc_nxt[CNT_STALL+s] = INC_W'(stall_vec[s]);
    end
    inc_nxt[CNT_BANK] = INC_W'(i_bank_conflict_cnt);
    for (int unsigned b = 0; b < NBUCKETS; b++) begin
      inc_nxt[CNT_HIST+b] = INC_W'(bucket_hit[b]);
    end
    inc_nxt[CNT_LANE_CG] = INC_W'(i_lane_gated_cnt);
    inc_nxt[CNT_UNIT_CG] = INC_W'(i_unit_gated_cnt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r <= '0;
    end else begin
      inc_r <= inc_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Count stage: one 64-bit add per counter; the carry out is the wrap
  // ---------------------------------------------------------------------------------------
  // Packed, so that synthesis keeps the counters as flops rather than a memory.
  logic [NCNT-1:0][CNT_W-1:0] cnt_r;
  logic [NCNT-1:0] wrap_nxt;
  logic [NCNT-1:0] wrap_r;

  for (genvar k = 0; k < NCNT; k++) begin : gen_cnt
    logic [CNT_W:0] sum;
    logic           upd;

    assign sum         = {1'b0, cnt_r[k]} + (CNT_W + 1)'(inc_r[k]);
    assign upd         = i_cnt_en && (inc_r[k] != '0);
    assign wrap_nxt[k] = upd && !i_cnt_clr && sum[CNT_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cnt_r[k] <= '0;
      end else if (i_cnt_clr) begin
        cnt_r[k] <= '0;
      end else if (upd) begin
        cnt_r[k] <= sum[CNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_r <= '0;
    end else begin
      wrap_r <= wrap_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_insn_retired   = cnt_r[CNT_INSN];
  assign o_eg_writes      = cnt_r[CNT_EG];
  assign o_bank_conflicts = cnt_r[CNT_BANK];
  assign o_lane_gated     = cnt_r[CNT_LANE_CG];
  assign o_unit_gated     = cnt_r[CNT_UNIT_CG];
  assign o_wrap           = wrap_r;

  for (genvar s = 0; s < NSTALL; s++) begin : gen_stall_out
    assign o_stall_cnt[s] = cnt_r[CNT_STALL+s];
  end

  for (genvar b = 0; b < NBUCKETS; b++) begin : gen_hist_out
    assign o_rd_lat_hist[b] = cnt_r[CNT_HIST+b];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Exactly one bucket per latency sample.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_lat_valid |-> $onehot(bucket_hit));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_lat_valid |-> (bucket_hit == '0));
  // A clear leaves every counter at zero.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_clr |=> (cnt_r[CNT_INSN] == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_retire_valid, i_rd_lat_valid, i_stall, i_cnt_en, i_cnt_clr}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_bank_conflict_cnt));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_lane_gated_cnt, i_unit_gated_cnt}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (int'(i_lane_gated_cnt) <= NLANES) && (int'(i_unit_gated_cnt) <= 4 * NLANES));
  for (genvar c = 0; c < NWCH; c++) begin : gen_wprog_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wprog[c].valid));
  end
`endif

endmodule : pip_ctrl_perf
