// Signals of the pip_hif instance of tb_hif, driven and sampled by the hif_* classes.
// use_model_dec selects the bench's model-based decoder responder instead of pip_dec.
interface hif_if (
    input logic clk
);
  import pip_pkg::*;
  logic       rst_n;
  logic       use_model_dec;
  // host
  logic       disp_valid;
  logic       disp_ready;
  pip_disp_t  disp;
  pip_tag_t   disp_tag;
  logic       resol_valid;
  pip_resol_t resol;
  logic       commit_valid;
  logic       flush_valid;
  pip_tag_t   flush_tag;
  logic       quiesce_req;
  logic       quiesce_ack;
  logic       mem_idle;
  logic       ib_empty;
  // decoder
  logic       dec_valid;
  pip_tag_t   dec_tag;
  pip_disp_t  dec_disp;
  logic       decd_valid;
  pip_tag_t   decd_tag;
  pip_dec_t   decd;
  logic       mdec_valid;  // model-based decoder responder
  pip_tag_t   mdec_tag;
  pip_dec_t   mdec;
  // LSU front end
  logic       mfe_valid;
  pip_tag_t   mfe_tag;
  pip_ibent_t mfe_ent;
  logic       mfe_ready;
  logic       mres_valid;
  pip_resol_t mres;
  // broadcasts
  logic       commit_bc_valid;
  pip_tag_t   commit_bc_tag;
  logic       kill_valid;
  pip_tag_t   kill_tag;
  // issue
  logic       iss_valid;
  pip_tag_t   iss_tag;
  pip_ibent_t iss_ent;
  pip_vl_t    iss_vl;
  logic       iss_partial;
  logic       iss_ready;
  logic       ib_wait;
  // status
  logic       vrf_init_done;
  logic       sb_empty;
  logic       lsu_idle;
endinterface
