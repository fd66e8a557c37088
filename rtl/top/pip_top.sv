// pip_top: Pipit-VPU, a RISC-V "V" Vector Extension 1.0 coprocessor for in-order RV64 hosts.
//
// The only integration point of the design: host interface and instruction buffer, decoder,
// scheduler with the chaining scoreboard, the ARITH0 sequencer with the VALU lanes, the shared
// arithmetic cluster (ARITH1 and ARITH2 sequencers, ARITH1 control and the host scalar port in
// pip_cluster_top, the units in the lanes), the vector LSU, the writeback, the lane-sliced VRF
// and the control block, connected by name. Ports are flat signals grouped by interface as
// doc/integration.rst lists them; the host handshakes are specified in
// doc/host-interface.rst. One clock (i_clk), synchronous active-low reset (i_rst_n).
module pip_top
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_valu_pkg::*;
  import pip_cluster_pkg::*;
(
    // Clock and reset
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Host dispatch
    input  logic                   i_disp_valid,
    output logic                   o_disp_ready,
    output logic [   IB_TAG_W-1:0] o_disp_tag,
    input  logic [           31:0] i_disp_insn,
    input  logic [       XLEN-1:0] i_disp_pc,
    input  logic [       XLEN-1:0] i_disp_opa,
    input  logic [       XLEN-1:0] i_disp_opb,
    input  logic                   i_disp_vill,
    input  logic                   i_disp_vma,
    input  logic                   i_disp_vta,
    input  logic [            2:0] i_disp_vsew,
    input  logic [            2:0] i_disp_vlmul,
    input  logic [       VL_W-1:0] i_disp_vl,
    input  logic [       VL_W-1:0] i_disp_vstart,
    input  logic [            2:0] i_disp_frm,
    input  logic [            1:0] i_disp_vxrm,
    input  logic [            1:0] i_disp_priv,
    // Host resolution
    output logic                   o_resol_valid,
    output logic [   IB_TAG_W-1:0] o_resol_tag,
    output logic [            1:0] o_resol_kind,
    output logic [            4:0] o_resol_cause,
    output logic [       XLEN-1:0] o_resol_tval,
    output logic [       VL_W-1:0] o_resol_elem,
    // Host commit and flush
    input  logic                   i_commit_valid,
    input  logic                   i_flush_valid,
    input  logic [   IB_TAG_W-1:0] i_flush_tag,
    // Host completion
    output logic                   o_cpl_valid,
    output logic [   IB_TAG_W-1:0] o_cpl_tag,
    output logic                   o_cpl_partial,
    output logic [            4:0] o_cpl_fflags,
    output logic                   o_cpl_vxsat,
    output logic                   o_cpl_xres_valid,
    output logic [       XLEN-1:0] o_cpl_xres,
    // Scalar arithmetic port
    input  logic                   i_sreq_valid,
    output logic                   o_sreq_ready,
    input  logic [SCALAR_ID_W-1:0] i_sreq_id,
    input  logic [            5:0] i_sreq_op,
    input  logic                   i_sreq_fmt_d,
    input  logic [            1:0] i_sreq_int_fmt,
    input  logic                   i_sreq_word,
    input  logic [            2:0] i_sreq_rm,
    input  logic [       XLEN-1:0] i_sreq_a,
    input  logic [       XLEN-1:0] i_sreq_b,
    input  logic [       XLEN-1:0] i_sreq_c,
    output logic                   o_srsp_valid,
    output logic [SCALAR_ID_W-1:0] o_srsp_id,
    output logic [       XLEN-1:0] o_srsp_result,
    output logic [            4:0] o_srsp_fflags,
    // Scalar memory ordering handshake
    input  logic                   i_ord_valid,
    input  logic                   i_ord_store,
    input  logic [   IB_TAG_W-1:0] i_ord_tag,
    output logic                   o_ord_ready,
    // Translation port
    output logic                   o_xreq_valid,
    input  logic                   i_xreq_ready,
    output logic [      VPN_W-1:0] o_xreq_vpn,
    output logic                   o_xreq_store,
    output logic [            1:0] o_xreq_priv,
    input  logic                   i_xrsp_valid,
    input  logic [      PPN_W-1:0] i_xrsp_ppn,
    input  logic                   i_xrsp_page_fault,
    input  logic                   i_xrsp_access_fault,
    input  logic                   i_xrsp_idempotent,
    input  logic                   i_xrsp_cacheable,
    output logic                   o_mem_idle,
    // AXI4 master: write address
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output logic [   AXI_ID_W-1:0] o_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [            7:0] o_axi_awlen,
    output logic [            2:0] o_axi_awsize,
    output logic [            1:0] o_axi_awburst,
    output logic                   o_axi_awlock,
    output logic [            3:0] o_axi_awcache,
    output logic [            2:0] o_axi_awprot,
    output logic [            3:0] o_axi_awqos,
    // AXI4 master: write data
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                   o_axi_wlast,
    // AXI4 master: write response
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_axi_bid,
    input  logic [            1:0] i_axi_bresp,
    // AXI4 master: read address
    output logic                   o_axi_arvalid,
    input  logic                   i_axi_arready,
    output logic [   AXI_ID_W-1:0] o_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [            7:0] o_axi_arlen,
    output logic [            2:0] o_axi_arsize,
    output logic [            1:0] o_axi_arburst,
    output logic                   o_axi_arlock,
    output logic [            3:0] o_axi_arcache,
    output logic [            2:0] o_axi_arprot,
    output logic [            3:0] o_axi_arqos,
    // AXI4 master: read data
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,
    input  logic [   AXI_ID_W-1:0] i_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [            1:0] i_axi_rresp,
    input  logic                   i_axi_rlast,
    // APB4 slave (control block)
    input  logic                   i_apb_psel,
    input  logic                   i_apb_penable,
    input  logic                   i_apb_pwrite,
    input  logic [           11:0] i_apb_paddr,
    input  logic [           31:0] i_apb_pwdata,
    input  logic [            3:0] i_apb_pstrb,
    input  logic [            2:0] i_apb_pprot,
    output logic                   o_apb_pready,
    output logic [           31:0] o_apb_prdata,
    output logic                   o_apb_pslverr,
    // Interrupt and quiesce
    output logic                   o_irq,
    input  logic                   i_quiesce_req,
    output logic                   o_quiesce_ack,
    // DFT: scan and MBIST
    input  logic                   i_scan_en,
    input  logic                   i_mbist_en,
    input  logic [            7:0] i_mbist_sel,
    input  logic                   i_mbist_we,
    input  logic [            7:0] i_mbist_addr,
    input  logic [    MBIST_W-1:0] i_mbist_wdata,
    output logic [    MBIST_W-1:0] o_mbist_rdata
);

  pip_cfg_check u_cfg_check ();

  // ---------------------------------------------------------------------------------------
  // Host dispatch payload
  // ---------------------------------------------------------------------------------------
  pip_disp_t disp;

  always_comb begin
    disp             = '0;
    disp.insn        = i_disp_insn;
    disp.pc          = i_disp_pc;
    disp.opa         = i_disp_opa;
    disp.opb         = i_disp_opb;
    disp.vtype.vill  = i_disp_vill;
    disp.vtype.vma   = i_disp_vma;
    disp.vtype.vta   = i_disp_vta;
    disp.vtype.vsew  = i_disp_vsew;
    disp.vtype.vlmul = i_disp_vlmul;
    disp.vl          = i_disp_vl;
    disp.vstart      = i_disp_vstart;
    disp.frm         = i_disp_frm;
    disp.vxrm        = i_disp_vxrm;
    disp.priv        = i_disp_priv;
  end

  // ---------------------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------------------
  // Host interface to decoder, LSU front end and scheduler
  pip_resol_t                                  resol;
  logic                                        dec_valid;
  pip_tag_t                                    dec_tag;
  pip_disp_t                                   dec_disp;
  logic                                        decd_valid;
  pip_tag_t                                    decd_tag;
  pip_dec_t                                    decd;
  logic                                        mfe_valid;
  pip_tag_t                                    mfe_tag;
  pip_ibent_t                                  mfe_ent;
  logic                                        mfe_ready;
  logic                                        mres_valid;
  pip_resol_t                                  mres;
  logic                                        commit_valid;
  pip_tag_t                                    commit_tag;
  logic                                        kill_valid;
  pip_tag_t                                    kill_tag;
  logic                                        ib_iss_valid;
  pip_tag_t                                    ib_iss_tag;
  pip_ibent_t                                  ib_iss_ent;
  pip_vl_t                                     ib_iss_vl;
  logic                                        ib_iss_partial;
  logic                                        ib_iss_ready;
  logic                                        ib_wait;
  logic                                        ib_empty;

  // Scheduler to units, scoreboard
  logic                                        unit_valid       [NUNITS];
  logic                                        unit_ready       [NUNITS];
  pip_iss_t                                    iss;
  pip_alloc_t                                  alloc;
  pip_hz_req_t                                 hz_req           [   NHZ];
  pip_hz_req_t                                 hz_nxt           [   NHZ];
  logic                                        hz_ok            [   NHZ];
  pip_sbid_t                                   sb_head;
  logic                                        sb_empty;
  pip_stall_t                                  stall;

  // VRF read requesters, progress, write channels
  pip_vrf_rreq_t                               rreq             [   NRQ];
  logic                                        rgnt             [   NRQ];
  pip_vrf_rrsp_t                               rrsp             [   NRQ];
  pip_rprog_t                                  rprog            [   NRQ];
  // Reads that name no scoreboard entry: the LSU's index reads (RQ_LSU_IX) are made before or
  // after the indexed instruction's issue, with the head entry as arbitration age only.
  logic                                        rprog_nosb       [   NRQ];
  pip_vrf_wr_t                                 vrf_wr           [  NWCH];
  pip_wprog_t                                  wprog            [  NWCH];
  logic                                        vrf_init_done;
  logic             [    VLEN-1:0]             v0;

  // Results to the writeback, retirement, completion
  pip_res_t                                    res              [  NRES];
  logic                                        res_credit       [  NRES];
  logic                                        retire_valid;
  pip_sbid_t                                   retire_sb;
  pip_cpl_t                                    cpl;

  // ARITH0 sequencer to the lanes
  pip_hz_req_t                                 a0_hz_req;
  pip_hz_req_t                                 a0_hz_nxt;
  pip_fu_req_t                                 a0_fu_req        [NLANES];
  pip_fu_rsp_t                                 a0_fu_rsp        [NLANES];
  pip_vrf_rreq_t                               a0_rreq          [NROLES];
  logic                                        a0_rgnt          [NROLES];
  pip_vrf_rrsp_t                               a0_rrsp          [NROLES];
  logic                                        a0_idle;

  // Shared arithmetic cluster: control to the lanes and back
  pip_hz_req_t                                 a1_hz_req;
  pip_hz_req_t                                 a1_hz_nxt;
  pip_hz_req_t                                 a2_hz_req;
  pip_hz_req_t                                 a2_hz_nxt;
  pip_vrf_rreq_t                               a1_rreq          [NROLES];
  logic                                        a1_rgnt          [NROLES];
  pip_vrf_rrsp_t                               a1_rrsp          [NROLES];
  pip_vrf_rreq_t                               a2_rreq          [NROLES];
  logic                                        a2_rgnt          [NROLES];
  pip_vrf_rrsp_t                               a2_rrsp          [NROLES];
  pip_cl_lane_in_t                             cl_lane_in       [NLANES];
  pip_cl_lane_out_t                            cl_lane_out      [NLANES];
  pip_sreq_t                                   sreq;
  pip_srsp_t                                   srsp;
  logic                                        cl_idle;
  logic                                        cl_vec_idle;
  logic             [  NLANES-1:0][CL_NCG-1:0] unit_clk_en;
  logic                                        exec_idle;
  pip_hz_req_t                                 perm_hz_req;
  pip_hz_req_t                                 perm_hz_nxt;
  pip_vrf_rreq_t                               perm_rreq;
  logic                                        perm_idle;

  // LSU
  pip_hz_req_t                                 lsu_hz_req       [     2];
  logic                                        lsu_hz_ok        [     2];
  logic                                        lsu_ixq_valid;
  pip_word_t                                   lsu_ixq_word;
  logic                                        lsu_ixq_wait;
  pip_vrf_rreq_t                               lsu_rreq         [     3];
  logic                                        lsu_rgnt         [     3];
  pip_vrf_rrsp_t                               lsu_rrsp         [     3];
  pip_buserr_t                                 buserr;
  logic                                        lsu_idle;

  // Events for the control block
  logic                                        ctrl_quiesce_req;
  logic                                        quiesce_req;
  logic                                        quiesce_ack;
  logic                                        einj_valid;
  logic             [NLANES_W-1:0]             einj_lane;
  logic             [  BANK_W-1:0]             einj_bank;
  logic             [   ECC_W-1:0]             einj_flip;
  logic             [  NLANES-1:0]             lane_clk_en;
  pip_ecc_evt_t                                ecc_evt;

  // ---------------------------------------------------------------------------------------
  // Host interface, instruction buffer and decoder
  // ---------------------------------------------------------------------------------------
  pip_hif u_hif (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_disp_valid   (i_disp_valid),
      .o_disp_ready   (o_disp_ready),
      .i_disp         (disp),
      .o_disp_tag     (o_disp_tag),
      .o_resol_valid  (o_resol_valid),
      .o_resol        (resol),
      .i_commit_valid (i_commit_valid),
      .i_flush_valid  (i_flush_valid),
      .i_flush_tag    (i_flush_tag),
      .i_quiesce_req  (quiesce_req),
      .o_quiesce_ack  (quiesce_ack),
      .o_mem_idle     (o_mem_idle),
      .o_ib_empty     (ib_empty),
      .o_dec_valid    (dec_valid),
      .o_dec_tag      (dec_tag),
      .o_dec_disp     (dec_disp),
      .i_decd_valid   (decd_valid),
      .i_decd_tag     (decd_tag),
      .i_decd         (decd),
      .o_mfe_valid    (mfe_valid),
      .o_mfe_tag      (mfe_tag),
      .o_mfe_ent      (mfe_ent),
      .i_mfe_ready    (mfe_ready),
      .i_mres_valid   (mres_valid),
      .i_mres         (mres),
      .o_commit_valid (commit_valid),
      .o_commit_tag   (commit_tag),
      .o_kill_valid   (kill_valid),
      .o_kill_tag     (kill_tag),
      .o_iss_valid    (ib_iss_valid),
      .o_iss_tag      (ib_iss_tag),
      .o_iss_ent      (ib_iss_ent),
      .o_iss_vl       (ib_iss_vl),
      .o_iss_partial  (ib_iss_partial),
      .i_iss_ready    (ib_iss_ready),
      .o_ib_wait      (ib_wait),
      .i_vrf_init_done(vrf_init_done),
      .i_sb_empty     (exec_idle),
      .i_lsu_idle     (lsu_idle)
  );

  assign o_resol_tag   = resol.tag;
  assign o_resol_kind  = resol.kind;
  assign o_resol_cause = resol.cause;
  assign o_resol_tval  = resol.tval;
  assign o_resol_elem  = resol.elem;

  pip_dec u_dec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (dec_valid),
      .i_tag       (dec_tag),
      .i_disp      (dec_disp),
      .i_kill_valid(kill_valid),
      .i_kill_tag  (kill_tag),
      .o_valid     (decd_valid),
      .o_tag       (decd_tag),
      .o_dec       (decd)
  );

  // ---------------------------------------------------------------------------------------
  // Scheduler and scoreboard
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NRQ; q++) rprog_nosb[q] = (q == RQ_LSU_IX);
  end

  pip_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_iss_valid   (ib_iss_valid),
      .i_iss_tag     (ib_iss_tag),
      .i_iss_ent     (ib_iss_ent),
      .i_iss_vl      (ib_iss_vl),
      .i_iss_partial (ib_iss_partial),
      .o_iss_ready   (ib_iss_ready),
      .i_ib_wait     (ib_wait),
      .o_unit_valid  (unit_valid),
      .i_unit_ready  (unit_ready),
      .o_iss         (iss),
      .o_alloc       (alloc),
      .i_hz_req      (hz_req),
      .i_hz_nxt      (hz_nxt),
      .o_hz_ok       (hz_ok),
      .i_ixq_valid   (lsu_ixq_valid),
      .i_ixq_word    (lsu_ixq_word),
      .o_ixq_wait    (lsu_ixq_wait),
      .i_rprog       (rprog),
      .i_rprog_nosb  (rprog_nosb),
      .i_wprog       (wprog),
      .i_retire_valid(retire_valid),
      .i_retire_sb   (retire_sb),
      .o_sb_head     (sb_head),
      .o_sb_empty    (sb_empty),
      .o_stall       (stall)
  );

  always_comb begin
    for (int unsigned i = 0; i < NHZ; i++) begin
      hz_req[i] = '0;
    end
    hz_req[HZ_LSU_LD] = lsu_hz_req[0];
    hz_req[HZ_LSU_ST] = lsu_hz_req[1];
    hz_req[HZ_ARITH0] = a0_hz_req;
    hz_req[HZ_ARITH1] = a1_hz_req;
    hz_req[HZ_ARITH2] = a2_hz_req;
    hz_req[HZ_PERM]   = perm_hz_req;
  end

  // Look-ahead requests of the hazard ports in the scheduler's HZ_AHEAD (the sequencers and
  // the permute unit's step generator; the LSU's two ports are same-cycle ports)
  always_comb begin
    for (int unsigned i = 0; i < NHZ; i++) begin
      hz_nxt[i] = '0;
    end
    hz_nxt[HZ_ARITH0] = a0_hz_nxt;
    hz_nxt[HZ_ARITH1] = a1_hz_nxt;
    hz_nxt[HZ_ARITH2] = a2_hz_nxt;
    hz_nxt[HZ_PERM]   = perm_hz_nxt;
  end

  assign lsu_hz_ok[0] = hz_ok[HZ_LSU_LD];
  assign lsu_hz_ok[1] = hz_ok[HZ_LSU_ST];

  // ---------------------------------------------------------------------------------------
  // ARITH0: sequencer and VALU lanes
  // ---------------------------------------------------------------------------------------
  pip_seq #(
      .CH(0)
  ) u_seq_a0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_iss_valid (unit_valid[UNIT_ARITH0]),
      .o_iss_ready (unit_ready[UNIT_ARITH0]),
      .i_iss       (iss),
      .o_hz_req    (a0_hz_req),
      .o_hz_nxt    (a0_hz_nxt),
      .i_hz_ok     (hz_ok[HZ_ARITH0]),
      .o_rreq      (a0_rreq),
      .i_rgnt      (a0_rgnt),
      .i_rrsp      (a0_rrsp),
      .i_v0        (v0),
      .o_fu_req    (a0_fu_req),
      .i_fu_ready  (1'b1),
      .i_fu_rsp    (a0_fu_rsp),
      .o_res       (res[UNIT_ARITH0]),
      .i_res_credit(res_credit[UNIT_ARITH0]),
      .o_idle      (a0_idle)
  );

  // ---------------------------------------------------------------------------------------
  // ARITH1 and ARITH2: sequencers, ARITH1 control and the host scalar port; the cluster's
  // units sit in the lanes
  // ---------------------------------------------------------------------------------------
  assign sreq = '{
          id: i_sreq_id,
          op: pip_sop_e'(i_sreq_op),
          fmt_d: i_sreq_fmt_d,
          int_fmt: i_sreq_int_fmt,
          word: i_sreq_word,
          rm: i_sreq_rm,
          a: i_sreq_a,
          b: i_sreq_b,
          c: i_sreq_c
      };

  pip_cluster_top u_cluster_top (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_scan_en      (i_scan_en),
      .i_a1_iss_valid (unit_valid[UNIT_ARITH1]),
      .o_a1_iss_ready (unit_ready[UNIT_ARITH1]),
      .i_a2_iss_valid (unit_valid[UNIT_ARITH2]),
      .o_a2_iss_ready (unit_ready[UNIT_ARITH2]),
      .i_iss          (iss),
      .o_a1_hz_req    (a1_hz_req),
      .o_a1_hz_nxt    (a1_hz_nxt),
      .i_a1_hz_ok     (hz_ok[HZ_ARITH1]),
      .o_a2_hz_req    (a2_hz_req),
      .o_a2_hz_nxt    (a2_hz_nxt),
      .i_a2_hz_ok     (hz_ok[HZ_ARITH2]),
      .o_a1_rreq      (a1_rreq),
      .i_a1_rgnt      (a1_rgnt),
      .i_a1_rrsp      (a1_rrsp),
      .o_a2_rreq      (a2_rreq),
      .i_a2_rgnt      (a2_rgnt),
      .i_a2_rrsp      (a2_rrsp),
      .i_v0           (v0),
      .o_cl_lane      (cl_lane_in),
      .i_cl_lane      (cl_lane_out),
      .o_a1_res       (res[UNIT_ARITH1]),
      .i_a1_res_credit(res_credit[UNIT_ARITH1]),
      .o_a2_res       (res[UNIT_ARITH2]),
      .i_a2_res_credit(res_credit[UNIT_ARITH2]),
      .i_sreq_valid   (i_sreq_valid),
      .o_sreq_ready   (o_sreq_ready),
      .i_sreq         (sreq),
      .o_srsp_valid   (o_srsp_valid),
      .o_srsp         (srsp),
      .o_idle         (cl_idle),
      .o_vec_idle     (cl_vec_idle),
      .o_unit_clk_en  (unit_clk_en)
  );

  assign o_srsp_id     = srsp.id;
  assign o_srsp_result = srsp.result;
  assign o_srsp_fflags = srsp.fflags;

  // Quiesce waits for the scoreboard to empty and for the arithmetic channels and the scalar
  // port to hold nothing (the host interface takes it as the scoreboard-empty condition).
  assign exec_idle     = sb_empty && a0_idle && cl_idle && perm_idle;

  // ---------------------------------------------------------------------------------------
  // Vector LSU
  // ---------------------------------------------------------------------------------------
  // Dispatch notification of vector memory instructions (LOAD-FP / STORE-FP with a vector
  // width), in the cycle of the host's dispatch handshake: the LSU tracks their tags from
  // dispatch for the scalar ordering handshake.
  logic dmem_valid;
  logic dmem_store;
  logic dmem_opc;
  logic dmem_vwidth;

  assign dmem_opc    = (i_disp_insn[6:0] == pip_isa_pkg::OPC_LOAD_FP) ||
                       (i_disp_insn[6:0] == pip_isa_pkg::OPC_STORE_FP);
  assign dmem_vwidth = (i_disp_insn[14:12] == pip_isa_pkg::MW_E8) ||
                       (i_disp_insn[14:12] == pip_isa_pkg::MW_E16) ||
                       (i_disp_insn[14:12] == pip_isa_pkg::MW_E32) ||
                       (i_disp_insn[14:12] == pip_isa_pkg::MW_E64);
  assign dmem_valid = i_disp_valid && o_disp_ready && dmem_opc && dmem_vwidth;
  assign dmem_store = (i_disp_insn[6:0] == pip_isa_pkg::OPC_STORE_FP);

  // MBIST of the read data buffer
  logic                  lsu_mbist_en;
  logic [AXI_DATA_W-1:0] lsu_mbist_rdata;

  assign lsu_mbist_en = i_mbist_en && (i_mbist_sel == 8'(MBIST_SEL_RDB));

  pip_lsu u_lsu (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mfe_valid        (mfe_valid),
      .i_mfe_tag          (mfe_tag),
      .i_mfe_ent          (mfe_ent),
      .o_mfe_ready        (mfe_ready),
      .o_mres_valid       (mres_valid),
      .o_mres             (mres),
      .i_commit_valid     (commit_valid),
      .i_commit_tag       (commit_tag),
      .i_kill_valid       (kill_valid),
      .i_kill_tag         (kill_tag),
      .i_dmem_valid       (dmem_valid),
      .i_dmem_tag         (o_disp_tag),
      .i_dmem_store       (dmem_store),
      .i_disp_tag         (o_disp_tag),
      .i_ib_wait          (ib_wait),
      .i_sb_empty         (sb_empty),
      .i_iss_valid        (unit_valid[UNIT_LSU]),
      .o_iss_ready        (unit_ready[UNIT_LSU]),
      .i_iss              (iss),
      .o_hz_req           (lsu_hz_req),
      .i_hz_ok            (lsu_hz_ok),
      .o_ixq_valid        (lsu_ixq_valid),
      .o_ixq_word         (lsu_ixq_word),
      .i_ixq_wait         (lsu_ixq_wait),
      .o_rreq             (lsu_rreq),
      .i_rgnt             (lsu_rgnt),
      .i_rrsp             (lsu_rrsp),
      .i_v0               (v0),
      .o_res              (res[UNIT_LSU]),
      .i_res_credit       (res_credit[UNIT_LSU]),
      .i_sb_head          (sb_head),
      .o_xreq_valid       (o_xreq_valid),
      .i_xreq_ready       (i_xreq_ready),
      .o_xreq_vpn         (o_xreq_vpn),
      .o_xreq_store       (o_xreq_store),
      .o_xreq_priv        (o_xreq_priv),
      .i_xrsp_valid       (i_xrsp_valid),
      .i_xrsp_ppn         (i_xrsp_ppn),
      .i_xrsp_page_fault  (i_xrsp_page_fault),
      .i_xrsp_access_fault(i_xrsp_access_fault),
      .i_xrsp_idempotent  (i_xrsp_idempotent),
      .i_xrsp_cacheable   (i_xrsp_cacheable),
      .i_ord_valid        (i_ord_valid),
      .i_ord_store        (i_ord_store),
      .i_ord_tag          (i_ord_tag),
      .o_ord_ready        (o_ord_ready),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awlock       (o_axi_awlock),
      .o_axi_awcache      (o_axi_awcache),
      .o_axi_awprot       (o_axi_awprot),
      .o_axi_awqos        (o_axi_awqos),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arlock       (o_axi_arlock),
      .o_axi_arcache      (o_axi_arcache),
      .o_axi_arprot       (o_axi_arprot),
      .o_axi_arqos        (o_axi_arqos),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .o_buserr           (buserr),
      .o_idle             (lsu_idle),
      .i_scan_en          (i_scan_en),
      .i_mbist_en         (lsu_mbist_en),
      .i_mbist_we         (i_mbist_we),
      .i_mbist_addr       (i_mbist_addr),
      .i_mbist_wdata      (i_mbist_wdata[AXI_DATA_W-1:0]),
      .o_mbist_rdata      (lsu_mbist_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // VRF read requesters: the three arithmetic channels, PERM and the LSU
  // ---------------------------------------------------------------------------------------
  // Requester of channel ch (0 .. 2) and role: vs2 and vs1 on the channel's own ports, vd on
  // the shared third-operand port.
  function automatic int unsigned f_rq(int unsigned ch, int unsigned role);
    return (role == 32'(ROLE_VS3)) ? (RQ_A0_VD + ch) : (RQ_A0_VS2 + 2 * ch + role);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NRQ; i++) begin
      rreq[i] = '0;
    end
    for (int unsigned r = 0; r < NROLES; r++) begin
      rreq[f_rq(0, r)] = a0_rreq[r];
      rreq[f_rq(1, r)] = a1_rreq[r];
      rreq[f_rq(2, r)] = a2_rreq[r];
    end
    rreq[RQ_PERM]   = perm_rreq;
    rreq[RQ_LSU_ST] = lsu_rreq[0];
    rreq[RQ_LSU_LD] = lsu_rreq[1];
    rreq[RQ_LSU_IX] = lsu_rreq[2];
  end

  for (genvar r = 0; r < NROLES; r++) begin : g_arith_rd
    assign a0_rgnt[r] = rgnt[f_rq(0, r)];
    assign a0_rrsp[r] = rrsp[f_rq(0, r)];
    assign a1_rgnt[r] = rgnt[f_rq(1, r)];
    assign a1_rrsp[r] = rrsp[f_rq(1, r)];
    assign a2_rgnt[r] = rgnt[f_rq(2, r)];
    assign a2_rrsp[r] = rrsp[f_rq(2, r)];
  end
  assign lsu_rgnt[0] = rgnt[RQ_LSU_ST];
  assign lsu_rgnt[1] = rgnt[RQ_LSU_LD];
  assign lsu_rgnt[2] = rgnt[RQ_LSU_IX];
  assign lsu_rrsp[0] = rrsp[RQ_LSU_ST];
  assign lsu_rrsp[1] = rrsp[RQ_LSU_LD];
  assign lsu_rrsp[2] = rrsp[RQ_LSU_IX];

  // ---------------------------------------------------------------------------------------
  // Permute and reduction unit (one VRF requester on the port it shares with the LSU)
  // ---------------------------------------------------------------------------------------
  pip_perm u_perm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_scan_en   (i_scan_en),
      .i_iss_valid (unit_valid[UNIT_PERM]),
      .o_iss_ready (unit_ready[UNIT_PERM]),
      .i_iss       (iss),
      .o_hz_req    (perm_hz_req),
      .o_hz_nxt    (perm_hz_nxt),
      .i_hz_ok     (hz_ok[HZ_PERM]),
      .o_rreq      (perm_rreq),
      .i_rgnt      (rgnt[RQ_PERM]),
      .i_rrsp      (rrsp[RQ_PERM]),
      .i_v0        (v0),
      .o_res       (res[UNIT_PERM]),
      .i_res_credit(res_credit[UNIT_PERM]),
      .o_idle      (perm_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Writeback: result sources ARITH0, ARITH1, ARITH2, PERM and the LSU
  // ---------------------------------------------------------------------------------------
  // MBIST of the result queue bodies: RAM select MBIST_SEL_RDB + 1 + source.
  localparam int unsigned MBIST_SEL_RESQ = MBIST_SEL_RDB + 1;

  logic [   NRES-1:0] wb_mbist_en;
  logic [MBIST_W-1:0] wb_mbist_rdata;

  for (genvar s = 0; s < NRES; s++) begin : gen_wb_mbist
    assign wb_mbist_en[s] = i_mbist_en && (i_mbist_sel == 8'(MBIST_SEL_RESQ + s));
  end

  pip_wb u_wb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_res         (res),
      .o_res_credit  (res_credit),
      .o_vrf_wr      (vrf_wr),
      .o_wprog       (wprog),
      .i_alloc       (alloc),
      .i_sb_head     (sb_head),
      .o_retire_valid(retire_valid),
      .o_retire_sb   (retire_sb),
      .o_cpl_valid   (o_cpl_valid),
      .o_cpl         (cpl),
      .i_scan_en     (i_scan_en),
      .i_mbist_en    (wb_mbist_en),
      .i_mbist_we    (i_mbist_we),
      .i_mbist_addr  (i_mbist_addr),
      .i_mbist_wdata (i_mbist_wdata),
      .o_mbist_rdata (wb_mbist_rdata)
  );

  assign o_cpl_tag        = cpl.tag;
  assign o_cpl_partial    = cpl.partial;
  assign o_cpl_fflags     = cpl.fflags;
  assign o_cpl_vxsat      = cpl.vxsat;
  assign o_cpl_xres_valid = cpl.xres_valid;
  assign o_cpl_xres       = cpl.xres;

  // ---------------------------------------------------------------------------------------
  // VRF: central control and one slice per lane
  // ---------------------------------------------------------------------------------------
  logic [                     NBANKS-1:0]                 slc_re            [NLANES];
  logic [                     NBANKS-1:0][BANK_ROW_W-1:0] slc_raddr         [NLANES];
  logic [                        NRQ-1:0][    BANK_W-1:0] slc_rq_bank       [NLANES];
  logic [                        NRQ-1:0][    LANE_W-1:0] slc_rq_data       [NLANES];
  logic [                     NBANKS-1:0]                 slc_ecc_single    [NLANES];
  logic [                     NBANKS-1:0]                 slc_ecc_double    [NLANES];
  logic [                     NBANKS-1:0][           7:0] slc_ecc_syndrome  [NLANES];
  logic [                     NBANKS-1:0]                 slc_we            [NLANES];
  logic [                     NBANKS-1:0][BANK_ROW_W-1:0] slc_waddr         [NLANES];
  logic [                     NBANKS-1:0][     ECC_W-1:0] slc_wdata         [NLANES];
  logic [                     NBANKS-1:0]                 slc_mbist_en      [NLANES];
  logic                                                   slc_mbist_we      [NLANES];
  logic [                 BANK_ROW_W-1:0]                 slc_mbist_addr    [NLANES];
  logic [                      ECC_W-1:0]                 slc_mbist_wdata   [NLANES];
  logic [                     BANK_W-1:0]                 slc_mbist_rsel    [NLANES];
  logic [                      ECC_W-1:0]                 slc_mbist_rdata   [NLANES];
  logic [$clog2(NLANES * NBANKS + 1)-1:0]                 ecc_single_cnt;
  logic [$clog2(NLANES * NBANKS + 1)-1:0]                 ecc_double_cnt;
  logic [            $clog2(NRQ + 1)-1:0]                 bank_conflict_cnt;
  logic                                                   einj_done;
  logic [                      ECC_W-1:0]                 vrf_mbist_rdata;

  pip_vrf_ctrl u_vrf_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rreq             (rreq),
      .o_rgnt             (rgnt),
      .o_rrsp             (rrsp),
      .i_sb_head          (sb_head),
      .o_rprog            (rprog),
      .i_wr               (vrf_wr),
      .o_init_done        (vrf_init_done),
      .o_v0               (v0),
      .o_ecc_evt          (ecc_evt),
      .o_ecc_single_cnt   (ecc_single_cnt),
      .o_ecc_double_cnt   (ecc_double_cnt),
      .o_bank_conflict_cnt(bank_conflict_cnt),
      .i_einj_valid       (einj_valid),
      .i_einj_lane        (einj_lane),
      .i_einj_bank        (einj_bank),
      .i_einj_flip        (einj_flip),
      .o_einj_done        (einj_done),
      .i_mbist_en         (i_mbist_en),
      .i_mbist_sel        (i_mbist_sel),
      .i_mbist_we         (i_mbist_we),
      .i_mbist_addr       (i_mbist_addr),
      .i_mbist_wdata      (i_mbist_wdata[ECC_W-1:0]),
      .o_mbist_rdata      (vrf_mbist_rdata),
      .o_slc_re           (slc_re),
      .o_slc_raddr        (slc_raddr),
      .o_slc_rq_bank      (slc_rq_bank),
      .i_slc_rq_data      (slc_rq_data),
      .i_slc_ecc_single   (slc_ecc_single),
      .i_slc_ecc_double   (slc_ecc_double),
      .i_slc_ecc_syndrome (slc_ecc_syndrome),
      .o_slc_we           (slc_we),
      .o_slc_waddr        (slc_waddr),
      .o_slc_wdata        (slc_wdata),
      .o_slc_mbist_en     (slc_mbist_en),
      .o_slc_mbist_we     (slc_mbist_we),
      .o_slc_mbist_addr   (slc_mbist_addr),
      .o_slc_mbist_wdata  (slc_mbist_wdata),
      .o_slc_mbist_rsel   (slc_mbist_rsel),
      .i_slc_mbist_rdata  (slc_mbist_rdata)
  );

  // Each lane runs on its own gated copy of i_clk (pip_icg inside pip_lane); the enables come
  // from the control block (pip_ctrl_cg: closed while no instruction and no lane user, the
  // LSU's index reader among them, needs the lane). The
  // lane's cluster units have gates of their own, enabled by pip_cluster_top.
  for (genvar l = 0; l < NLANES; l++) begin : g_lane
    pip_lane u_lane (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_clk_en          (lane_clk_en[l]),
        .i_scan_en         (i_scan_en),
        .i_mbist_active    (i_mbist_en),
        .i_vrf_re          (slc_re[l]),
        .i_vrf_raddr       (slc_raddr[l]),
        .i_vrf_rq_bank     (slc_rq_bank[l]),
        .o_vrf_rq_data     (slc_rq_data[l]),
        .o_vrf_ecc_single  (slc_ecc_single[l]),
        .o_vrf_ecc_double  (slc_ecc_double[l]),
        .o_vrf_ecc_syndrome(slc_ecc_syndrome[l]),
        .i_vrf_we          (slc_we[l]),
        .i_vrf_waddr       (slc_waddr[l]),
        .i_vrf_wdata       (slc_wdata[l]),
        .i_mbist_en        (slc_mbist_en[l]),
        .i_mbist_we        (slc_mbist_we[l]),
        .i_mbist_addr      (slc_mbist_addr[l]),
        .i_mbist_wdata     (slc_mbist_wdata[l]),
        .i_mbist_rsel      (slc_mbist_rsel[l]),
        .o_mbist_rdata     (slc_mbist_rdata[l]),
        .i_a0_req          (a0_fu_req[l]),
        .o_a0_rsp          (a0_fu_rsp[l]),
        .i_cl              (cl_lane_in[l]),
        .o_cl              (cl_lane_out[l])
    );
  end

  // MBIST read data, one cycle after the access: the RAM selected by the access. The VRF
  // control returns zero when its last MBIST read selected none of its banks.
  logic mbist_rdb_sel_r;
  logic mbist_wb_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbist_rdb_sel_r <= 1'b0;
      mbist_wb_sel_r  <= 1'b0;
    end else if (i_mbist_en) begin
      mbist_rdb_sel_r <= (i_mbist_sel == 8'(MBIST_SEL_RDB));
      mbist_wb_sel_r  <= (wb_mbist_en != '0);
    end
  end

  assign o_mbist_rdata = mbist_rdb_sel_r ? MBIST_W'(lsu_mbist_rdata) :
                         mbist_wb_sel_r ? wb_mbist_rdata : MBIST_W'(vrf_mbist_rdata);

  // ---------------------------------------------------------------------------------------
  // Control block: APB4 registers, counters, read-latency monitor, error logs, interrupts,
  // quiesce, lane clock-gate control, injection
  // ---------------------------------------------------------------------------------------
  pip_ctrl u_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_pready       (o_apb_pready),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pslverr      (o_apb_pslverr),
      .i_retire_valid     (retire_valid),
      .i_wprog            (wprog),
      .i_stall            (stall),
      .i_bank_conflict_cnt(bank_conflict_cnt),
      .i_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .i_axi_arid         (o_axi_arid),
      .i_axi_rvalid       (i_axi_rvalid),
      .i_axi_rready       (o_axi_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rlast        (i_axi_rlast),
      .i_ecc_evt          (ecc_evt),
      .i_ecc_single_cnt   (ecc_single_cnt),
      .i_ecc_double_cnt   (ecc_double_cnt),
      .o_einj_valid       (einj_valid),
      .o_einj_lane        (einj_lane),
      .o_einj_bank        (einj_bank),
      .o_einj_flip        (einj_flip),
      .i_einj_done        (einj_done),
      .i_buserr           (buserr),
      .o_irq              (o_irq),
      .o_quiesce_req      (ctrl_quiesce_req),
      .i_quiesce_ack      (quiesce_ack),
      .i_disp_valid       (i_disp_valid),
      .i_ib_empty         (ib_empty),
      .i_sb_empty         (sb_empty),
      .i_a0_idle          (a0_idle),
      .i_cl_vec_idle      (cl_vec_idle),
      .i_perm_idle        (perm_idle),
      .i_lsu_idle         (lsu_idle),
      .i_vrf_init_done    (vrf_init_done),
      .i_sreq_valid       (i_sreq_valid),
      .i_cl_idle          (cl_idle),
      .i_mbist_en         (i_mbist_en),
      .o_lane_clk_en      (lane_clk_en),
      .i_unit_clk_en      (unit_clk_en)
  );

  assign quiesce_req   = i_quiesce_req || ctrl_quiesce_req;
  assign o_quiesce_ack = quiesce_ack;

endmodule : pip_top
