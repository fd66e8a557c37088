// Signals of pip_vrf_ctrl (and, through the top, its slices), driven and sampled by vrf_test.
interface vrf_if (
    input logic clk
);
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  localparam int unsigned ECC_CNT_W = $clog2(NLANES * NBANKS + 1);
  localparam int unsigned RQ_CNT_W = $clog2(NRQ + 1);

  logic                                  rst_n;
  pip_vrf_rreq_t                         rreq              [ NRQ];
  logic                                  rgnt              [ NRQ];
  pip_vrf_rrsp_t                         rrsp              [ NRQ];
  pip_sbid_t                             sb_head;
  pip_rprog_t                            rprog             [ NRQ];
  pip_vrf_wr_t                           wr                [NWCH];
  logic                                  init_done;
  logic          [pip_cfg_pkg::VLEN-1:0] v0;
  pip_ecc_evt_t                          ecc_evt;
  logic          [        ECC_CNT_W-1:0] ecc_single_cnt;
  logic          [        ECC_CNT_W-1:0] ecc_double_cnt;
  logic          [         RQ_CNT_W-1:0] bank_conflict_cnt;
  logic                                  einj_valid;
  logic          [         NLANES_W-1:0] einj_lane;
  logic          [           BANK_W-1:0] einj_bank;
  logic          [            ECC_W-1:0] einj_flip;
  logic                                  einj_done;
  logic                                  mbist_en;
  logic          [                  7:0] mbist_sel;
  logic                                  mbist_we;
  logic          [                  7:0] mbist_addr;
  logic          [            ECC_W-1:0] mbist_wdata;
  logic          [            ECC_W-1:0] mbist_rdata;
endinterface
