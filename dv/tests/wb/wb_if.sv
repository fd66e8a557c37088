// Signals of pip_wb, driven and sampled by wb_test.
interface wb_if (
    input logic clk
);
  import pip_pkg::*;
  logic                      rst_n;
  pip_res_t                  res              [NRES];
  logic                      res_credit       [NRES];
  pip_vrf_wr_t               vrf_wr           [NWCH];
  pip_wprog_t                wprog            [NWCH];
  pip_alloc_t                alloc;
  pip_sbid_t                 sb_head;
  logic                      retire_valid;
  pip_sbid_t                 retire_sb;
  logic                      cpl_valid;
  pip_cpl_t                  cpl;
  // Test ports (idle unless wb_mbist_test drives them)
  logic                      scan_en = 1'b0;
  logic        [   NRES-1:0] mbist_en = '0;
  logic                      mbist_we = 1'b0;
  logic        [        7:0] mbist_addr = '0;
  logic        [MBIST_W-1:0] mbist_wdata = '0;
  logic        [MBIST_W-1:0] mbist_rdata;
endinterface
