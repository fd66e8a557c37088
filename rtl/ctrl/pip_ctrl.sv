// pip_ctrl: control block. APB4 register block (pip_ctrl_regs, generated from pip_regs.rdl),
// performance counters (pip_ctrl_perf) with the AXI read-latency monitor (pip_ctrl_rdlat), ECC
// and bus-error logs (pip_ctrl_elog), saturating ECC error counts, interrupt, quiesce request,
// per-lane clock-gate control (pip_ctrl_cg), ECC error injection.
// APB4: zero wait states; a transfer's access cycle has o_apb_pready high, with o_apb_pslverr
//   for an unmapped address. A write takes effect at the end of its access cycle.
// Events (counters, ECC, bus errors) at the inputs in cycle t are registered in t+1 and show in
//   the registers from t+2; o_irq (registered) rises in t+3 for an enabled interrupt.
// Error injection: o_einj_valid is high while EINJ.ARM is set and EINJ.LANE names a lane;
//   i_einj_done (combinational from pip_vrf_ctrl, only while o_einj_valid) clears ARM at the
//   end of its cycle, so exactly one write is corrupted.
// Read latency: a burst whose first R beat is in cycle r is counted in RD_LAT_HIST from r+3.
// o_quiesce_req comes from a register flop; i_quiesce_ack is registered before QUIESCE.ACK.
// o_lane_clk_en: a flop per lane (pip_ctrl_cg: closed while the lane has nothing to do) ORed
//   with i_mbist_en; LANE_CG.OFF shows the flops. CG_LANE_GATED counts closed lane gates and
//   CG_UNIT_GATED closed cluster-unit gates (a unit of a closed lane counts as closed), per
//   cycle, like the other counters.
module pip_ctrl
  import pip_cfg_pkg::*;
  import pip_pkg::*;
#(
    localparam int unsigned RQ_CNT_W  = $clog2(NRQ + 1),
    localparam int unsigned ECC_CNT_W = $clog2(NLANES * NBANKS + 1),
    localparam int unsigned RD_LAT_W  = 10
) (
    // Clock and reset
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // APB4 slave
    input  logic                              i_apb_psel,
    input  logic                              i_apb_penable,
    input  logic                              i_apb_pwrite,
    input  logic         [         11:0]      i_apb_paddr,
    input  logic         [         31:0]      i_apb_pwdata,
    input  logic         [          3:0]      i_apb_pstrb,
    input  logic         [          2:0]      i_apb_pprot,
    output logic                              o_apb_pready,
    output logic         [         31:0]      o_apb_prdata,
    output logic                              o_apb_pslverr,
    // Performance events: retirement and write progress (pip_wb), stalls (pip_sched), bank
    // conflicts (pip_vrf_ctrl)
    input  logic                              i_retire_valid,
    input  pip_wprog_t                        i_wprog            [NWCH],
    input  pip_stall_t                        i_stall,
    input  logic         [ RQ_CNT_W-1:0]      i_bank_conflict_cnt,
    // AXI4 read address and read data handshakes of the memory port (monitored)
    input  logic                              i_axi_arvalid,
    input  logic                              i_axi_arready,
    input  logic         [ AXI_ID_W-1:0]      i_axi_arid,
    input  logic                              i_axi_rvalid,
    input  logic                              i_axi_rready,
    input  logic         [ AXI_ID_W-1:0]      i_axi_rid,
    input  logic                              i_axi_rlast,
    // ECC events and error injection (pip_vrf_ctrl)
    input  pip_ecc_evt_t                      i_ecc_evt,
    input  logic         [ECC_CNT_W-1:0]      i_ecc_single_cnt,
    input  logic         [ECC_CNT_W-1:0]      i_ecc_double_cnt,
    output logic                              o_einj_valid,
    output logic         [ NLANES_W-1:0]      o_einj_lane,
    output logic         [   BANK_W-1:0]      o_einj_bank,
    output logic         [    ECC_W-1:0]      o_einj_flip,
    input  logic                              i_einj_done,
    // Bus errors (pip_lsu)
    input  pip_buserr_t                       i_buserr,
    // Interrupt (level, registered)
    output logic                              o_irq,
    // Quiesce (pip_hif): request bit, acknowledge status
    output logic                              o_quiesce_req,
    input  logic                              i_quiesce_ack,
    // Lane clock gates: dispatch offered (pin), IB empty (pip_hif), scoreboard empty
    // (pip_sched), lane users idle (ARITH0, ARITH1 and ARITH2, PERM, LSU), VRF initialization
    // done (pip_vrf_ctrl), host scalar request offered (pin), shared cluster control idle
    // (pip_cluster_top), MBIST access (pin); functional enable of lane L's gate; the cluster
    // units' gate enables (pip_cluster_top, counters only)
    input  logic                              i_disp_valid,
    input  logic                              i_ib_empty,
    input  logic                              i_sb_empty,
    input  logic                              i_a0_idle,
    input  logic                              i_cl_vec_idle,
    input  logic                              i_perm_idle,
    input  logic                              i_lsu_idle,
    input  logic                              i_vrf_init_done,
    input  logic                              i_sreq_valid,
    input  logic                              i_cl_idle,
    input  logic                              i_mbist_en,
    output logic         [   NLANES-1:0]      o_lane_clk_en,
    input  logic         [   NLANES-1:0][3:0] i_unit_clk_en
);

  localparam int unsigned NSTALL = 6;
  localparam int unsigned NBUCKETS = 8;
  localparam int unsigned NCNT = NSTALL + NBUCKETS + 5;
  localparam int unsigned NUNIT_CG = 4;  // cluster-unit clock gates per lane
  localparam int unsigned LG_CNT_W = $clog2(NLANES + 1);
  localparam int unsigned UG_CNT_W = $clog2(NLANES * NUNIT_CG + 1);
  localparam int unsigned CNT_W = 64;
  localparam int unsigned ERR_CNT_W = 32;
  localparam int unsigned ECC_LOG_W = NLANES_W + VRF_WORD_W + ECC_SYN_W;
  localparam int unsigned BUS_LOG_W = 2 + 1 + AXI_ADDR_W + XLEN;
  localparam int unsigned FLIP_IDX_W = 7;  // EINJ.BIT0 / BIT1

  // The register map sizes its fields for the largest configuration.
  if (NLANES > 8 || NLANES_W > 3) begin : gen_lanes_check
    $error("pip_ctrl: LANE_CG.EN, EINJ.LANE and the log LANE fields hold at most 8 lanes");
  end
  if (VRF_WORD_W > 8 || ECC_SYN_W != 8) begin : gen_ecc_log_check
    $error("pip_ctrl: the ECC log fields hold 8-bit words and syndromes");
  end
  if (BANK_W != 2 || ECC_W > (1 << FLIP_IDX_W)) begin : gen_einj_check
    $error("pip_ctrl: EINJ holds a 2-bit bank and 7-bit codeword bit indices");
  end
  if (AXI_ADDR_W > 56) begin : gen_addr_check
    $error("pip_ctrl: BUS_ADDR.ADDR holds at most 56 address bits");
  end
  if (VLEN > 65535 || AXI_DATA_W > 65535 || IB_DEPTH > 255 || RT_ENTRIES > 255 ||
      SB_DEPTH > 255) begin : gen_cfg_check
    $error("pip_ctrl: a configuration value does not fit its CONFIG0/CONFIG1 field");
  end

  // ---------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------
  pip_ctrl_regs_pkg::pip_regs__in_t  hwif_in;
  pip_ctrl_regs_pkg::pip_regs__out_t hwif_out;

  pip_ctrl_regs u_regs (
      .clk          (i_clk),
      .rst_n        (i_rst_n),
      .s_apb_psel   (i_apb_psel),
      .s_apb_penable(i_apb_penable),
      .s_apb_pwrite (i_apb_pwrite),
      .s_apb_pprot  (i_apb_pprot),
      .s_apb_paddr  (i_apb_paddr),
      .s_apb_pwdata (i_apb_pwdata),
      .s_apb_pstrb  (i_apb_pstrb),
      .s_apb_pready (o_apb_pready),
      .s_apb_prdata (o_apb_prdata),
      .s_apb_pslverr(o_apb_pslverr),
      .hwif_in      (hwif_in),
      .hwif_out     (hwif_out)
  );

  // Configuration constants
  assign hwif_in.CONFIG0.VLEN.next       = 16'(VLEN);
  assign hwif_in.CONFIG0.LANES.next      = 8'(NLANES);
  assign hwif_in.CONFIG0.IB_DEPTH.next   = 8'(IB_DEPTH);
  assign hwif_in.CONFIG1.AXI_DATA_W.next = 16'(AXI_DATA_W);
  assign hwif_in.CONFIG1.RD_BURSTS.next  = 8'(RT_ENTRIES);
  assign hwif_in.CONFIG1.SB_DEPTH.next   = 8'(SB_DEPTH);

  // ---------------------------------------------------------------------------------------
  // Performance counters
  // ---------------------------------------------------------------------------------------
  logic [   CNT_W-1:0] insn_retired;
  logic [   CNT_W-1:0] eg_writes;
  logic [   CNT_W-1:0] stall_cnt      [  NSTALL];
  logic [   CNT_W-1:0] bank_conflicts;
  logic [   CNT_W-1:0] rd_lat_hist    [NBUCKETS];
  logic [    NCNT-1:0] cnt_wrap;
  logic                rd_lat_valid;
  logic [RD_LAT_W-1:0] rd_lat;
  logic [   CNT_W-1:0] lane_gated;
  logic [   CNT_W-1:0] unit_gated;
  logic [LG_CNT_W-1:0] lane_gated_cnt;
  logic [UG_CNT_W-1:0] unit_gated_cnt;

  pip_ctrl_rdlat #(
      .RD_LAT_W(RD_LAT_W)
  ) u_rdlat (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arvalid     (i_axi_arvalid),
      .i_arready     (i_axi_arready),
      .i_arid        (i_axi_arid),
      .i_rvalid      (i_axi_rvalid),
      .i_rready      (i_axi_rready),
      .i_rid         (i_axi_rid),
      .i_rlast       (i_axi_rlast),
      .o_sample_valid(rd_lat_valid),
      .o_sample      (rd_lat)
  );

  pip_ctrl_perf #(
      .RD_LAT_W(RD_LAT_W)
  ) u_perf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cnt_en           (hwif_out.CNT_CTRL.EN.value),
      .i_cnt_clr          (hwif_out.CNT_CTRL.CLR.value),
      .i_retire_valid     (i_retire_valid),
      .i_wprog            (i_wprog),
      .i_stall            (i_stall),
      .i_bank_conflict_cnt(i_bank_conflict_cnt),
      .i_rd_lat_valid     (rd_lat_valid),
      .i_rd_lat           (rd_lat),
      .i_lane_gated_cnt   (lane_gated_cnt),
      .i_unit_gated_cnt   (unit_gated_cnt),
      .o_insn_retired     (insn_retired),
      .o_eg_writes        (eg_writes),
      .o_stall_cnt        (stall_cnt),
      .o_bank_conflicts   (bank_conflicts),
      .o_rd_lat_hist      (rd_lat_hist),
      .o_lane_gated       (lane_gated),
      .o_unit_gated       (unit_gated),
      .o_wrap             (cnt_wrap)
  );

  assign hwif_in.INSN_RETIRED.COUNT.next        = insn_retired;
  assign hwif_in.EG_WRITES.COUNT.next           = eg_writes;
  assign hwif_in.STALL_IB_EMPTY.COUNT.next      = stall_cnt[0];
  assign hwif_in.STALL_NOT_COMMITTED.COUNT.next = stall_cnt[1];
  assign hwif_in.STALL_UNIT_BUSY.COUNT.next     = stall_cnt[2];
  assign hwif_in.STALL_SB_FULL.COUNT.next       = stall_cnt[3];
  assign hwif_in.STALL_RAW.COUNT.next           = stall_cnt[4];
  assign hwif_in.STALL_WAR_WAW.COUNT.next       = stall_cnt[5];
  assign hwif_in.BANK_CONFLICTS.COUNT.next      = bank_conflicts;
  for (genvar b = 0; b < NBUCKETS; b++) begin : gen_hist
    assign hwif_in.RD_LAT_HIST[b].COUNT.next = rd_lat_hist[b];
  end
  assign hwif_in.CG_LANE_GATED.COUNT.next          = lane_gated;
  assign hwif_in.CG_UNIT_GATED.COUNT.next          = unit_gated;

  // Wrap flags in register map order
  assign hwif_in.CNT_OVF.INSN_RETIRED.hwset        = cnt_wrap[0];
  assign hwif_in.CNT_OVF.EG_WRITES.hwset           = cnt_wrap[1];
  assign hwif_in.CNT_OVF.STALL_IB_EMPTY.hwset      = cnt_wrap[2];
  assign hwif_in.CNT_OVF.STALL_NOT_COMMITTED.hwset = cnt_wrap[3];
  assign hwif_in.CNT_OVF.STALL_UNIT_BUSY.hwset     = cnt_wrap[4];
  assign hwif_in.CNT_OVF.STALL_SB_FULL.hwset       = cnt_wrap[5];
  assign hwif_in.CNT_OVF.STALL_RAW.hwset           = cnt_wrap[6];
  assign hwif_in.CNT_OVF.STALL_WAR_WAW.hwset       = cnt_wrap[7];
  assign hwif_in.CNT_OVF.BANK_CONFLICTS.hwset      = cnt_wrap[8];
  assign hwif_in.CNT_OVF.RD_LAT_HIST0.hwset        = cnt_wrap[9];
  assign hwif_in.CNT_OVF.RD_LAT_HIST1.hwset        = cnt_wrap[10];
  assign hwif_in.CNT_OVF.RD_LAT_HIST2.hwset        = cnt_wrap[11];
  assign hwif_in.CNT_OVF.RD_LAT_HIST3.hwset        = cnt_wrap[12];
  assign hwif_in.CNT_OVF.RD_LAT_HIST4.hwset        = cnt_wrap[13];
  assign hwif_in.CNT_OVF.RD_LAT_HIST5.hwset        = cnt_wrap[14];
  assign hwif_in.CNT_OVF.RD_LAT_HIST6.hwset        = cnt_wrap[15];
  assign hwif_in.CNT_OVF.RD_LAT_HIST7.hwset        = cnt_wrap[16];
  assign hwif_in.CNT_OVF.CG_LANE_GATED.hwset       = cnt_wrap[17];
  assign hwif_in.CNT_OVF.CG_UNIT_GATED.hwset       = cnt_wrap[18];

  // ---------------------------------------------------------------------------------------
  // Error event registers (payloads load only with their valid)
  // ---------------------------------------------------------------------------------------
  logic                 ecc_valid_r;
  logic                 ecc_dbl_r;
  logic [ECC_LOG_W-1:0] ecc_payload_r;
  logic [ECC_CNT_W-1:0] ecc_single_cnt_r;
  logic [ECC_CNT_W-1:0] ecc_double_cnt_r;
  logic                 bus_valid_r;
  logic [BUS_LOG_W-1:0] bus_payload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_valid_r      <= 1'b0;
      ecc_single_cnt_r <= '0;
      ecc_double_cnt_r <= '0;
      bus_valid_r      <= 1'b0;
    end else begin
      ecc_valid_r      <= i_ecc_evt.valid;
      ecc_single_cnt_r <= i_ecc_single_cnt;
      ecc_double_cnt_r <= i_ecc_double_cnt;
      bus_valid_r      <= i_buserr.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ecc_evt.valid) begin
      ecc_dbl_r     <= i_ecc_evt.dbl;
      ecc_payload_r <= {i_ecc_evt.lane, i_ecc_evt.word, i_ecc_evt.syndrome};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_buserr.valid) begin
      bus_payload_r <= {i_buserr.resp, i_buserr.write, i_buserr.addr, i_buserr.pc};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Error logs
  // ---------------------------------------------------------------------------------------
  logic                 ce_log_valid;
  logic [ECC_LOG_W-1:0] ce_log;
  logic                 ue_log_valid;
  logic [ECC_LOG_W-1:0] ue_log;
  logic                 bus_log_valid;
  logic [BUS_LOG_W-1:0] bus_log;

  pip_ctrl_elog #(
      .W(ECC_LOG_W)
  ) u_ce_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt  (ecc_valid_r && !ecc_dbl_r),
      .i_data (ecc_payload_r),
      .i_clr  (hwif_out.ERR_CTRL.CE_LOG_CLR.value),
      .o_valid(ce_log_valid),
      .o_data (ce_log)
  );

  pip_ctrl_elog #(
      .W(ECC_LOG_W)
  ) u_ue_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt  (ecc_valid_r && ecc_dbl_r),
      .i_data (ecc_payload_r),
      .i_clr  (hwif_out.ERR_CTRL.UE_LOG_CLR.value),
      .o_valid(ue_log_valid),
      .o_data (ue_log)
  );

  pip_ctrl_elog #(
      .W(BUS_LOG_W)
  ) u_bus_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_evt  (bus_valid_r),
      .i_data (bus_payload_r),
      .i_clr  (hwif_out.ERR_CTRL.BUS_LOG_CLR.value),
      .o_valid(bus_log_valid),
      .o_data (bus_log)
  );

  // ECC log payload: {lane, word, syndrome}
  assign hwif_in.ECC_CE_LOG.VALID.next    = ce_log_valid;
  assign hwif_in.ECC_CE_LOG.LANE.next     = 3'(ce_log[ECC_LOG_W-1-:NLANES_W]);
  assign hwif_in.ECC_CE_LOG.WORD.next     = 8'(ce_log[ECC_SYN_W+:VRF_WORD_W]);
  assign hwif_in.ECC_CE_LOG.SYNDROME.next = ce_log[ECC_SYN_W-1:0];
  assign hwif_in.ECC_UE_LOG.VALID.next    = ue_log_valid;
  assign hwif_in.ECC_UE_LOG.LANE.next     = 3'(ue_log[ECC_LOG_W-1-:NLANES_W]);
  assign hwif_in.ECC_UE_LOG.WORD.next     = 8'(ue_log[ECC_SYN_W+:VRF_WORD_W]);
  assign hwif_in.ECC_UE_LOG.SYNDROME.next = ue_log[ECC_SYN_W-1:0];

  // Bus log payload: {resp, write, addr, pc}
  assign hwif_in.BUS_LOG.VALID.next       = bus_log_valid;
  assign hwif_in.BUS_LOG.RESP.next        = bus_log[BUS_LOG_W-1-:2];
  assign hwif_in.BUS_LOG.WRITE.next       = bus_log[XLEN+AXI_ADDR_W];
  assign hwif_in.BUS_ADDR.ADDR.next       = 56'(bus_log[XLEN+:AXI_ADDR_W]);
  assign hwif_in.BUS_PC.PC.next           = bus_log[XLEN-1:0];

  // ---------------------------------------------------------------------------------------
  // ECC error counts: saturating, cleared by ERR_CTRL.ECC_CNT_CLR
  // ---------------------------------------------------------------------------------------
  logic [1:0][ECC_CNT_W-1:0] ecc_cnt_inc;
  logic [1:0][ERR_CNT_W-1:0] ecc_cnt_r;

  assign ecc_cnt_inc[0] = ecc_single_cnt_r;
  assign ecc_cnt_inc[1] = ecc_double_cnt_r;

  for (genvar e = 0; e < 2; e++) begin : gen_ecc_cnt
    logic [ERR_CNT_W:0] sum;

    assign sum = {1'b0, ecc_cnt_r[e]} + (ERR_CNT_W + 1)'(ecc_cnt_inc[e]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ecc_cnt_r[e] <= '0;
      end else if (hwif_out.ERR_CTRL.ECC_CNT_CLR.value) begin
        ecc_cnt_r[e] <= '0;
      end else if (ecc_cnt_inc[e] != '0) begin
        ecc_cnt_r[e] <= sum[ERR_CNT_W] ? '1 : sum[ERR_CNT_W-1:0];
      end
    end
  end

  assign hwif_in.ECC_CE_CNT.COUNT.next = ecc_cnt_r[0];
  assign hwif_in.ECC_UE_CNT.COUNT.next = ecc_cnt_r[1];

  // ---------------------------------------------------------------------------------------
  // Interrupts: status set by the registered events (set wins over a same-cycle W1C)
  // ---------------------------------------------------------------------------------------
  logic irq_r;

  assign hwif_in.INT_STATUS.ECC_CE.hwset  = (ecc_single_cnt_r != '0);
  assign hwif_in.INT_STATUS.ECC_UE.hwset  = (ecc_double_cnt_r != '0);
  assign hwif_in.INT_STATUS.BUS_ERR.hwset = bus_valid_r;
  assign hwif_in.INT_STATUS.CNT_OVF.hwset = |cnt_wrap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= (hwif_out.INT_STATUS.ECC_CE.value && hwif_out.INT_ENABLE.ECC_CE.value)
          || (hwif_out.INT_STATUS.ECC_UE.value && hwif_out.INT_ENABLE.ECC_UE.value)
          || (hwif_out.INT_STATUS.BUS_ERR.value && hwif_out.INT_ENABLE.BUS_ERR.value)
          || (hwif_out.INT_STATUS.CNT_OVF.value && hwif_out.INT_ENABLE.CNT_OVF.value);
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------------------
  // Quiesce and clock-gate enables
  // ---------------------------------------------------------------------------------------
  logic quiesce_ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_ack_r <= 1'b0;
    end else begin
      quiesce_ack_r <= i_quiesce_ack;
    end
  end

  assign hwif_in.QUIESCE.ACK.next = quiesce_ack_r;
  assign o_quiesce_req            = hwif_out.QUIESCE.REQ.value;

  logic [NLANES-1:0] lane_off;

  pip_ctrl_cg u_cg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cg_en        (hwif_out.LANE_CG.EN.value[NLANES-1:0]),
      .i_disp_valid   (i_disp_valid),
      .i_ib_empty     (i_ib_empty),
      .i_sb_empty     (i_sb_empty),
      .i_a0_idle      (i_a0_idle),
      .i_cl_vec_idle  (i_cl_vec_idle),
      .i_perm_idle    (i_perm_idle),
      .i_lsu_idle     (i_lsu_idle),
      .i_vrf_init_done(i_vrf_init_done),
      .i_sreq_valid   (i_sreq_valid),
      .i_cl_idle      (i_cl_idle),
      .i_mbist_en     (i_mbist_en),
      .o_lane_clk_en  (o_lane_clk_en),
      .o_lane_off     (lane_off)
  );

  assign hwif_in.LANE_CG.OFF.next = 8'(lane_off);

  // Closed gates of this cycle for the counters: a closed lane gate closes its units too.
  logic [NLANES*NUNIT_CG-1:0] unit_closed;

  for (genvar l = 0; l < NLANES; l++) begin : gen_unit_closed
    assign unit_closed[l*NUNIT_CG+:NUNIT_CG] = lane_off[l] ? '1 : ~i_unit_clk_en[l];
  end

  pip_popcount #(
      .WIDTH(NLANES)
  ) u_lane_gated_cnt (
      .i_data (lane_off),
      .o_count(lane_gated_cnt)
  );

  pip_popcount #(
      .WIDTH(NLANES * NUNIT_CG)
  ) u_unit_gated_cnt (
      .i_data (unit_closed),
      .o_count(unit_gated_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // ECC error injection
  // ---------------------------------------------------------------------------------------
  logic [FLIP_IDX_W-1:0] einj_bit0;
  logic [FLIP_IDX_W-1:0] einj_bit1;
  logic                  einj_lane_ok;

  assign einj_bit0    = hwif_out.EINJ.BIT0.value;
  assign einj_bit1    = hwif_out.EINJ.BIT1.value;
  // A lane number at or above NLANES names no lane: the injection stays armed.
  assign einj_lane_ok = ({1'b0, hwif_out.EINJ.LANE.value} < 4'(NLANES));

  for (genvar i = 0; i < ECC_W; i++) begin : gen_flip
    assign o_einj_flip[i] = (einj_bit0 == FLIP_IDX_W'(i))
        || (hwif_out.EINJ.DOUBLE.value && (einj_bit1 == FLIP_IDX_W'(i)));
  end

  assign o_einj_valid           = hwif_out.EINJ.ARM.value && einj_lane_ok;
  assign o_einj_lane            = hwif_out.EINJ.LANE.value[NLANES_W-1:0];
  assign o_einj_bank            = hwif_out.EINJ.BANK.value;
  assign hwif_in.EINJ.ARM.hwclr = i_einj_done;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // APB4: the access phase follows a setup phase of the same transfer.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_apb_psel && !i_apb_penable) |=> (i_apb_psel && i_apb_penable));
  // Zero wait states: every access phase completes, and only an access phase.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_apb_psel && i_apb_penable) |-> o_apb_pready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_apb_pready |-> (i_apb_psel && i_apb_penable));
  // Injection: done only while armed; the next cycle is disarmed unless software re-armed.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_einj_done |-> o_einj_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_einj_flip) <= 2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_apb_psel, i_ecc_evt.valid, i_buserr.valid, i_einj_done, i_quiesce_ack}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_ecc_single_cnt, i_ecc_double_cnt}
  ));
  // The logged ECC event is one of the counted errors.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ecc_evt.valid |-> (i_ecc_evt.dbl ? (i_ecc_double_cnt != '0)
                                                      : (i_ecc_single_cnt != '0)));
`endif

endmodule : pip_ctrl
