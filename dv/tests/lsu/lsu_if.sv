// lsu_if: the ports of pip_lsu other than AXI4 and translation (which use tb_axi_if and
// tb_xlate_if), plus the ports of the pip_dec instance that produces the decoded records.
// Signals in "registered" groups are driven by the bench right after the rising edge; the
// same-cycle answers (hazard ok, VRF grants) are driven at the falling edge.
interface lsu_if
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    input logic clk
);
  // Decoder instance (IB side)
  logic                     dec_in_valid;
  pip_tag_t                 dec_in_tag;
  pip_disp_t                dec_in_disp;
  logic                     dec_out_valid;
  pip_tag_t                 dec_out_tag;
  pip_dec_t                 dec_out;
  // Front end
  logic                     mfe_valid;
  pip_tag_t                 mfe_tag;
  pip_ibent_t               mfe_ent;
  logic                     mfe_ready;
  logic                     mres_valid;
  pip_resol_t               mres;
  logic                     commit_valid;
  pip_tag_t                 commit_tag;
  logic                     kill_valid;
  pip_tag_t                 kill_tag;
  logic                     dmem_valid;
  pip_tag_t                 dmem_tag;
  logic                     dmem_store;
  pip_tag_t                 disp_tag;
  logic                     ib_wait;
  logic                     sb_empty;
  // Issue
  logic                     iss_valid;
  logic                     iss_ready;
  pip_iss_t                 iss;
  // Hazard checks
  pip_hz_req_t              hz_req        [2];
  logic                     hz_ok         [2];
  // Index query
  logic                     ixq_valid;
  pip_word_t                ixq_word;
  logic                     ixq_wait;
  // VRF reads
  pip_vrf_rreq_t            rreq          [3];
  logic                     rgnt          [3];
  pip_vrf_rrsp_t            rrsp          [3];
  logic          [VLEN-1:0] v0;
  // Results
  pip_res_t                 res;
  logic                     res_credit;
  pip_sbid_t                sb_head;
  // Ordering handshake
  logic                     ord_valid;
  logic                     ord_store;
  pip_tag_t                 ord_tag;
  logic                     ord_ready;
  // Status
  pip_buserr_t              buserr;
  logic                     idle;
endinterface : lsu_if
