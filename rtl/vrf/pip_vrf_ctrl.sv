// pip_vrf_ctrl: central control of the lane-sliced VRF.
// Reads: NRQ requesters hold i_rreq until o_rgnt (combinational, pip_vrf_arb: oldest first, one
//   grant per logical port and per bank). Grant in cycle t: with VRF_RD_LAT = 3 the bank read
//   enables and rows are registered (grant stage) and go to every slice from a flop in t+1,
//   where the banks read (VRF_RD_LAT = 2: the banks read in t); o_rprog in t+1; o_rrsp (valid,
//   lane words of the slices) in t+VRF_RD_LAT, one cycle.
// Writes: i_wr[NWCH] (at most one per bank) go to the bank write ports of the enabled lanes in
//   the same cycle, with the injected error of the control block applied. o_v0, the flop copy
//   of v0, follows every write of a v0 word in the same edge. A read returns the words written
//   before the cycle in which its bank reads.
// Init: after reset, cycle k writes the zero codeword to row k of every bank (BANK_ROWS
//   cycles); o_init_done rises after the last row. No grant and no functional write before.
// Events: ECC errors of the reads granted in t (slice flags in t+VRF_RD_LAT) are reported one
//   cycle later (one event, doubles first, then lowest lane * NBANKS + bank; counts of all);
//   bank conflicts of the arbitration in t are counted in t+2.
// MBIST: one port, i_mbist_sel = lane * NBANKS + bank, access in the cycle of the inputs,
//   o_mbist_rdata from the next cycle (zero when the last MBIST read selected no VRF RAM).
module pip_vrf_ctrl
  import pip_cfg_pkg::*;
  import pip_pkg::*;
#(
    localparam int unsigned ECC_CNT_W = $clog2(NLANES * NBANKS + 1),
    localparam int unsigned RQ_CNT_W  = $clog2(NRQ + 1)
) (
    // Clock and reset
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // Read requests, grants and responses
    input  pip_vrf_rreq_t                                    i_rreq             [   NRQ],
    output logic                                             o_rgnt             [   NRQ],
    output pip_vrf_rrsp_t                                    o_rrsp             [   NRQ],
    // Scoreboard: age reference and read progress
    input  pip_sbid_t                                        i_sb_head,
    output pip_rprog_t                                       o_rprog            [   NRQ],
    // Write channels from the writeback
    input  pip_vrf_wr_t                                      i_wr               [  NWCH],
    // Status
    output logic                                             o_init_done,
    output logic          [        VLEN-1:0]                 o_v0,
    // Events to the control block
    output pip_ecc_evt_t                                     o_ecc_evt,
    output logic          [   ECC_CNT_W-1:0]                 o_ecc_single_cnt,
    output logic          [   ECC_CNT_W-1:0]                 o_ecc_double_cnt,
    output logic          [    RQ_CNT_W-1:0]                 o_bank_conflict_cnt,
    // ECC error injection from the control block
    input  logic                                             i_einj_valid,
    input  logic          [    NLANES_W-1:0]                 i_einj_lane,
    input  logic          [      BANK_W-1:0]                 i_einj_bank,
    input  logic          [       ECC_W-1:0]                 i_einj_flip,
    output logic                                             o_einj_done,
    // MBIST port
    input  logic                                             i_mbist_en,
    input  logic          [ MBIST_SEL_W-1:0]                 i_mbist_sel,
    input  logic                                             i_mbist_we,
    input  logic          [MBIST_ADDR_W-1:0]                 i_mbist_addr,
    input  logic          [       ECC_W-1:0]                 i_mbist_wdata,
    output logic          [       ECC_W-1:0]                 o_mbist_rdata,
    // Slices, element [L] to the slice of lane L: bank reads (cycle t + VRF_RD_LAT - 2)
    output logic          [      NBANKS-1:0]                 o_slc_re           [NLANES],
    output logic          [      NBANKS-1:0][BANK_ROW_W-1:0] o_slc_raddr        [NLANES],
    // Slices: requester data select and data (cycle t + VRF_RD_LAT)
    output logic          [         NRQ-1:0][    BANK_W-1:0] o_slc_rq_bank      [NLANES],
    input  logic          [         NRQ-1:0][    LANE_W-1:0] i_slc_rq_data      [NLANES],
    // Slices: ECC flags per bank read (cycle t + VRF_RD_LAT)
    input  logic          [      NBANKS-1:0]                 i_slc_ecc_single   [NLANES],
    input  logic          [      NBANKS-1:0]                 i_slc_ecc_double   [NLANES],
    input  logic          [      NBANKS-1:0][ ECC_SYN_W-1:0] i_slc_ecc_syndrome [NLANES],
    // Slices: bank writes
    output logic          [      NBANKS-1:0]                 o_slc_we           [NLANES],
    output logic          [      NBANKS-1:0][BANK_ROW_W-1:0] o_slc_waddr        [NLANES],
    output logic          [      NBANKS-1:0][     ECC_W-1:0] o_slc_wdata        [NLANES],
    // Slices: MBIST
    output logic          [      NBANKS-1:0]                 o_slc_mbist_en     [NLANES],
    output logic                                             o_slc_mbist_we     [NLANES],
    output logic          [  BANK_ROW_W-1:0]                 o_slc_mbist_addr   [NLANES],
    output logic          [       ECC_W-1:0]                 o_slc_mbist_wdata  [NLANES],
    output logic          [      BANK_W-1:0]                 o_slc_mbist_rsel   [NLANES],
    input  logic          [       ECC_W-1:0]                 i_slc_mbist_rdata  [NLANES]
);

  localparam int unsigned NRAMS = NLANES * NBANKS;
  localparam int unsigned RAM_IDX_W = $clog2(NRAMS);
  localparam logic [BANK_ROW_W-1:0] ROW_LAST = BANK_ROW_W'(BANK_ROWS - 1);

  if (BANK_ROWS != (1 << BANK_ROW_W)) begin : gen_rows_check
    $error("pip_vrf_ctrl: BANK_ROWS must be a power of two");
  end
  if ((BANK_ROW_W > MBIST_ADDR_W) || (NRAMS > (1 << MBIST_SEL_W))) begin : gen_mbist_check
    $error("pip_vrf_ctrl: the VRF RAMs must fit the MBIST select and address");
  end
  if (NBANKS != 4) begin : gen_banks_check
    $error("pip_vrf_ctrl: the MBIST select and the word layout assume four banks");
  end
  if (VRF_RD_LAT != 2 && VRF_RD_LAT != 3) begin : gen_lat_check
    $error("pip_vrf_ctrl: VRF_RD_LAT is 3 (grant stage) or 2 (banks read in the grant cycle)");
  end

  // ---------------------------------------------------------------------------------------
  // Reset-time init
  // ---------------------------------------------------------------------------------------
  logic                  init_done_r;
  logic [BANK_ROW_W-1:0] init_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == ROW_LAST) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------------------
  // Read arbitration (cycle t)
  // ---------------------------------------------------------------------------------------
  logic                   arb_en;
  logic      [   NRQ-1:0] grant;
  logic      [   NRQ-1:0] conflict;
  logic      [NBANKS-1:0] bank_re;
  pip_word_t [NBANKS-1:0] bank_word;

  // MBIST runs on an idle block: while it owns a RAM no functional read is granted.
  assign arb_en = init_done_r && !i_mbist_en;

  pip_vrf_arb u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rreq     (i_rreq),
      .i_sb_head  (i_sb_head),
      .i_en       (arb_en),
      .o_grant    (grant),
      .o_conflict (conflict),
      .o_bank_re  (bank_re),
      .o_bank_word(bank_word)
  );

  for (genvar i = 0; i < NRQ; i++) begin : gen_rgnt
    assign o_rgnt[i] = grant[i];
  end

  // ---------------------------------------------------------------------------------------
  // Bank reads. VRF_RD_LAT = 3: grant stage, the bank reads of the arbitration in t reach the
  // slices from flops in t+1, so neither the arbitration nor the row select shares a cycle with
  // the RAM's address path. VRF_RD_LAT = 2: the banks read in the grant cycle.
  // ---------------------------------------------------------------------------------------
  logic      [NBANKS-1:0]                 slc_re;  // bank reads of this cycle
  logic      [NBANKS-1:0][BANK_ROW_W-1:0] slc_row;
  pip_word_t [NBANKS-1:0]                 slc_word;

  if (VRF_RD_LAT == 3) begin : gen_grant_stage
    logic      [NBANKS-1:0] bank_re_r;
    pip_word_t [NBANKS-1:0] bank_word_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_re_r <= '0;
      end else begin
        bank_re_r <= bank_re;
      end
    end

    for (genvar b = 0; b < NBANKS; b++) begin : gen_bank
      always_ff @(posedge i_clk) begin
        if (bank_re[b]) begin
          bank_word_r[b] <= bank_word[b];
        end
      end
    end

    assign slc_re   = bank_re_r;
    assign slc_word = bank_word_r;
  end else begin : gen_grant_read
    assign slc_re   = bank_re;
    assign slc_word = bank_word;
  end

  for (genvar b = 0; b < NBANKS; b++) begin : gen_slc_row
    assign slc_row[b] = slc_word[b][VRF_WORD_W-1:BANK_W];
  end

  for (genvar l = 0; l < NLANES; l++) begin : gen_slc_rd
    assign o_slc_re[l]    = slc_re;
    assign o_slc_raddr[l] = slc_row;
  end

  // ---------------------------------------------------------------------------------------
  // Read pipeline: progress (t+1); bank read (t + VRF_RD_LAT - 2), decode in the slice, data
  // select and response (t + VRF_RD_LAT). grant_q_r[k] and rq_bank_q_r[k] hold the grants of
  // cycle t-k-1.
  // ---------------------------------------------------------------------------------------
  logic          [VRF_RD_LAT-1:0][NRQ-1:0]             grant_q_r;
  logic          [VRF_RD_LAT-1:0][NRQ-1:0][BANK_W-1:0] rq_bank_q_r;
  pip_vrf_rreq_t                                       rprog_r     [NRQ];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_q_r <= '0;
    end else begin
      grant_q_r <= {grant_q_r[VRF_RD_LAT-2:0], grant};
    end
  end

  // The request registers load every valid request, granted or not: their contents matter only
  // after a grant (grant_q_r), and the grant then drives no register enable of its own.
  for (genvar i = 0; i < NRQ; i++) begin : gen_rq_pipe
    always_ff @(posedge i_clk) begin
      if (i_rreq[i].valid) begin
        rprog_r[i]        <= i_rreq[i];
        rq_bank_q_r[0][i] <= i_rreq[i].word[BANK_W-1:0];
      end
    end

    for (genvar k = 1; k < VRF_RD_LAT; k++) begin : gen_stage
      always_ff @(posedge i_clk) begin
        if (grant_q_r[k-1][i]) begin
          rq_bank_q_r[k][i] <= rq_bank_q_r[k-1][i];
        end
      end
    end

    always_comb begin
      o_rprog[i]       = rprog_r[i];
      o_rprog[i].valid = grant_q_r[0][i];
    end

    always_comb begin
      o_rrsp[i].valid = grant_q_r[VRF_RD_LAT-1][i];
      for (int unsigned l = 0; l < NLANES; l++) begin
        o_rrsp[i].data[l] = i_slc_rq_data[l][i];
      end
    end
  end

  for (genvar l = 0; l < NLANES; l++) begin : gen_slc_sel
    assign o_slc_rq_bank[l] = rq_bank_q_r[VRF_RD_LAT-1];
  end

  // ---------------------------------------------------------------------------------------
  // Bank conflict count: conflicts of cycle t registered in t+1, counted in t+2
  // ---------------------------------------------------------------------------------------
  logic [     NRQ-1:0] conflict_r;
  logic [RQ_CNT_W-1:0] conflict_cnt;
  logic [RQ_CNT_W-1:0] conflict_cnt_r;

  pip_popcount #(
      .WIDTH(NRQ)
  ) u_conflict_cnt (
      .i_data (conflict_r),
      .o_count(conflict_cnt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conflict_r     <= '0;
      conflict_cnt_r <= '0;
    end else begin
      conflict_r     <= conflict;
      conflict_cnt_r <= conflict_cnt;
    end
  end

  assign o_bank_conflict_cnt = conflict_cnt_r;

  // ---------------------------------------------------------------------------------------
  // Write path: channel to bank routing, init override, error injection
  // ---------------------------------------------------------------------------------------
  logic [NBANKS-1:0][      NWCH-1:0]            wr_sel;
  logic [NLANES-1:0][    NBANKS-1:0]            fn_we;
  logic [NBANKS-1:0][BANK_ROW_W-1:0]            fn_waddr;
  logic [NLANES-1:0][    NBANKS-1:0][ECC_W-1:0] fn_wdata;
  logic [NLANES-1:0][    NBANKS-1:0]            bank_we;
  logic [NBANKS-1:0][BANK_ROW_W-1:0]            bank_waddr;
  logic [NLANES-1:0][    NBANKS-1:0][ECC_W-1:0] bank_wdata;
  logic [NLANES-1:0][    NBANKS-1:0]            einj_hit;

  // Functional writes: the writeback guarantees at most one channel per bank (asserted), so
  // the channel select is an AND-OR multiplexer.
  always_comb begin
    fn_we    = '0;
    fn_waddr = '0;
    fn_wdata = '0;
    for (int unsigned b = 0; b < NBANKS; b++) begin
      for (int unsigned c = 0; c < NWCH; c++) begin
        wr_sel[b][c] = i_wr[c].valid && (i_wr[c].word[BANK_W-1:0] == BANK_W'(b));
        fn_waddr[b] |= wr_sel[b][c] ? i_wr[c].word[VRF_WORD_W-1:BANK_W] : '0;
        for (int unsigned l = 0; l < NLANES; l++) begin
          fn_we[l][b] |= wr_sel[b][c] && i_wr[c].lane_we[l];
          fn_wdata[l][b] |= wr_sel[b][c] ? i_wr[c].data[l] : '0;
        end
      end
    end
  end

  // Init owns the write ports until it is done: every lane and bank, row init_row_r, the zero
  // codeword (zero data has zero check bits).
  always_comb begin
    if (!init_done_r) begin
      bank_we    = '1;
      bank_waddr = {NBANKS{init_row_r}};
      bank_wdata = '0;
    end else begin
      bank_we    = fn_we;
      bank_waddr = fn_waddr;
      bank_wdata = fn_wdata;
    end
  end

  // Error injection: the first functional write of the chosen lane and bank stores its
  // codeword with i_einj_flip applied. The control block drops its request on o_einj_done.
  for (genvar l = 0; l < NLANES; l++) begin : gen_einj_lane
    for (genvar b = 0; b < NBANKS; b++) begin : gen_einj_bank
      assign einj_hit[l][b] = i_einj_valid && init_done_r && fn_we[l][b] &&
          (i_einj_lane == NLANES_W'(l)) && (i_einj_bank == BANK_W'(b));
    end
  end

  assign o_einj_done = (einj_hit != '0);

  for (genvar l = 0; l < NLANES; l++) begin : gen_slc_wr
    assign o_slc_we[l]    = bank_we[l];
    assign o_slc_waddr[l] = bank_waddr;
    for (genvar b = 0; b < NBANKS; b++) begin : gen_bank
      assign o_slc_wdata[l][b] = bank_wdata[l][b] ^ (einj_hit[l][b] ? i_einj_flip : '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // v0 flop copy: v0 word j is in bank j mod NBANKS, row j / NBANKS; it takes the data bits of
  // every bank write of that word (before error injection) in the same edge as the RAM.
  // ---------------------------------------------------------------------------------------
  logic [EGS_PER_REG-1:0][NLANES-1:0][LANE_W-1:0] v0_r;

  for (genvar j = 0; j < EGS_PER_REG; j++) begin : gen_v0_eg
    localparam int unsigned V0_BANK = j % NBANKS;
    localparam logic [BANK_ROW_W-1:0] V0_ROW = BANK_ROW_W'(j / NBANKS);
    for (genvar l = 0; l < NLANES; l++) begin : gen_lane
      always_ff @(posedge i_clk) begin
        if (bank_we[l][V0_BANK] && (bank_waddr[V0_BANK] == V0_ROW)) begin
          v0_r[j][l] <= bank_wdata[l][V0_BANK][LANE_W-1:0];
        end
      end
    end
  end

  assign o_v0 = v0_r;

  // ---------------------------------------------------------------------------------------
  // ECC events: flags of the bank reads of cycle r arrive in r+2 with the words kept here
  // ---------------------------------------------------------------------------------------
  pip_word_t [NBANKS-1:0] rd_word_q1_r;
  pip_word_t [NBANKS-1:0] rd_word_q2_r;
  logic      [NBANKS-1:0] rd_re_q1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_re_q1_r <= '0;
    end else begin
      rd_re_q1_r <= slc_re;
    end
  end

  for (genvar b = 0; b < NBANKS; b++) begin : gen_rd_word
    always_ff @(posedge i_clk) begin
      if (slc_re[b]) begin
        rd_word_q1_r[b] <= slc_word[b];
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_re_q1_r[b]) begin
        rd_word_q2_r[b] <= rd_word_q1_r[b];
      end
    end
  end

  logic      [    NRAMS-1:0] ecc_single;
  logic      [    NRAMS-1:0] ecc_double;
  logic      [    NRAMS-1:0] ecc_any;
  logic      [    NRAMS-1:0] ecc_rank;
  logic      [    NRAMS-1:0] unused_ecc_pick;
  logic      [RAM_IDX_W-1:0] ecc_pick_idx;
  logic                      ecc_valid;
  logic      [ NLANES_W-1:0] ecc_lane;
  logic      [   BANK_W-1:0] ecc_bank;
  logic      [ECC_CNT_W-1:0] ecc_single_cnt;
  logic      [ECC_CNT_W-1:0] ecc_double_cnt;
  logic                      ecc_evt_valid_r;
  logic                      ecc_evt_dbl_r;
  logic      [ NLANES_W-1:0] ecc_evt_lane_r;
  pip_word_t                 ecc_evt_word_r;
  logic      [ECC_SYN_W-1:0] ecc_evt_syndrome_r;
  logic      [ECC_CNT_W-1:0] ecc_single_cnt_r;
  logic      [ECC_CNT_W-1:0] ecc_double_cnt_r;

  // Candidate k = lane * NBANKS + bank. Rank 0 (double) before rank 1 (single); among equal
  // ranks the lowest k, which is the tie rule of pip_arb_age.
  for (genvar l = 0; l < NLANES; l++) begin : gen_ecc_lane
    for (genvar b = 0; b < NBANKS; b++) begin : gen_bank
      assign ecc_single[l*NBANKS+b] = i_slc_ecc_single[l][b];
      assign ecc_double[l*NBANKS+b] = i_slc_ecc_double[l][b];
    end
  end

  assign ecc_any  = ecc_single | ecc_double;
  assign ecc_rank = ~ecc_double;

  pip_arb_age #(
      .N    (NRAMS),
      .AGE_W(1)
  ) u_ecc_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ecc_any),
      .i_age      (ecc_rank),
      .o_grant    (unused_ecc_pick),
      .o_grant_idx(ecc_pick_idx),
      .o_valid    (ecc_valid)
  );

  assign ecc_bank = ecc_pick_idx[BANK_W-1:0];
  if (NLANES > 1) begin : gen_ecc_lane_idx
    assign ecc_lane = ecc_pick_idx[RAM_IDX_W-1:BANK_W];
  end else begin : gen_ecc_lane_zero
    assign ecc_lane = '0;
  end

  pip_popcount #(
      .WIDTH(NRAMS)
  ) u_ecc_single_cnt (
      .i_data (ecc_single),
      .o_count(ecc_single_cnt)
  );

  pip_popcount #(
      .WIDTH(NRAMS)
  ) u_ecc_double_cnt (
      .i_data (ecc_double),
      .o_count(ecc_double_cnt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_evt_valid_r  <= 1'b0;
      ecc_single_cnt_r <= '0;
      ecc_double_cnt_r <= '0;
    end else begin
      ecc_evt_valid_r  <= ecc_valid;
      ecc_single_cnt_r <= ecc_single_cnt;
      ecc_double_cnt_r <= ecc_double_cnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ecc_valid) begin
      ecc_evt_dbl_r      <= ecc_double[ecc_pick_idx];
      ecc_evt_lane_r     <= ecc_lane;
      ecc_evt_word_r     <= rd_word_q2_r[ecc_bank];
      ecc_evt_syndrome_r <= i_slc_ecc_syndrome[ecc_lane][ecc_bank];
    end
  end

  always_comb begin
    o_ecc_evt.valid    = ecc_evt_valid_r;
    o_ecc_evt.dbl      = ecc_evt_dbl_r;
    o_ecc_evt.lane     = ecc_evt_lane_r;
    o_ecc_evt.word     = ecc_evt_word_r;
    o_ecc_evt.syndrome = ecc_evt_syndrome_r;
  end
  assign o_ecc_single_cnt = ecc_single_cnt_r;
  assign o_ecc_double_cnt = ecc_double_cnt_r;

  // ---------------------------------------------------------------------------------------
  // MBIST select decode: RAM lane * NBANKS + bank; rows at or above BANK_ROWS are not accessed
  // ---------------------------------------------------------------------------------------
  logic                            mbist_addr_ok;
  logic [  NLANES-1:0][NBANKS-1:0] mbist_hit;
  logic                            mbist_rd;
  logic                            mbist_rd_hit_r;
  logic [NLANES_W-1:0]             mbist_lane_r;
  logic [  BANK_W-1:0]             mbist_bank_r;

  assign mbist_addr_ok = (i_mbist_addr < MBIST_ADDR_W'(BANK_ROWS));

  for (genvar l = 0; l < NLANES; l++) begin : gen_mbist_lane
    for (genvar b = 0; b < NBANKS; b++) begin : gen_bank
      assign mbist_hit[l][b] = i_mbist_en && mbist_addr_ok &&
          (i_mbist_sel == MBIST_SEL_W'(l * NBANKS + b));
    end
    assign o_slc_mbist_en[l]    = mbist_hit[l];
    assign o_slc_mbist_we[l]    = i_mbist_we;
    assign o_slc_mbist_addr[l]  = i_mbist_addr[BANK_ROW_W-1:0];
    assign o_slc_mbist_wdata[l] = i_mbist_wdata;
    assign o_slc_mbist_rsel[l]  = mbist_bank_r;
  end

  assign mbist_rd = i_mbist_en && !i_mbist_we;

  // The read data select follows each MBIST read; a read of no VRF RAM shows zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbist_rd_hit_r <= 1'b0;
    end else if (mbist_rd) begin
      mbist_rd_hit_r <= (mbist_hit != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mbist_rd) begin
      mbist_lane_r <= i_mbist_sel[BANK_W+:NLANES_W];
      mbist_bank_r <= i_mbist_sel[BANK_W-1:0];
    end
  end

  assign o_mbist_rdata = mbist_rd_hit_r ? i_slc_mbist_rdata[mbist_lane_r] : '0;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NRQ-1:0] rreq_valid;

  for (genvar i = 0; i < NRQ; i++) begin : gen_rq_check
    pip_vrf_rreq_t held_r;
    logic          pending_r;

    assign rreq_valid[i] = i_rreq[i].valid;

    // A request that was not granted must be presented again, unchanged.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r <= 1'b0;
      end else begin
        pending_r <= i_rreq[i].valid && !o_rgnt[i];
      end
      held_r <= i_rreq[i];
    end

    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> (i_rreq[i] == held_r))
    else $error("pip_vrf_ctrl: request %0d withdrawn or changed before its grant", i);
    a_req_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rreq[i].valid))
    else $error("pip_vrf_ctrl: request %0d valid unknown", i);
  end

  for (genvar b = 0; b < NBANKS; b++) begin : gen_wr_check
    a_one_write_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_sel[b]))
    else $error("pip_vrf_ctrl: two write channels on bank %0d", b);
  end

  for (genvar c = 0; c < NWCH; c++) begin : gen_wch_check
    a_wr_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wr[c].valid))
    else $error("pip_vrf_ctrl: write channel %0d valid unknown", c);
    a_no_write_in_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_wr[c].valid)
    else $error("pip_vrf_ctrl: write on channel %0d during init", c);
  end

  a_no_read_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> (rreq_valid == '0))
  else $error("pip_vrf_ctrl: read request during init");
  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_sb_head))
  else $error("pip_vrf_ctrl: scoreboard head unknown");
  a_einj_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(einj_hit))
  else $error("pip_vrf_ctrl: error injected into more than one bank write");
  a_mbist_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mbist_hit))
  else $error("pip_vrf_ctrl: MBIST select decodes to more than one RAM");
  a_mbist_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_mbist_en))
  else $error("pip_vrf_ctrl: MBIST enable unknown");
`endif

endmodule
