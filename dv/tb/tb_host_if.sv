// tb_host_if: host side of pip_top (doc/host-interface.rst): dispatch, resolution, commit,
// flush, completion, scalar arithmetic port, ordering handshake, memory idle and quiesce.
// Host outputs are driven by the host agent after a rising edge; VPU outputs are sampled by
// the agents right after the rising edge that ends the cycle (values of that cycle).
interface tb_host_if
  import pip_pkg::*;
(
    input logic clk
);
  // Dispatch
  logic       disp_valid;
  logic       disp_ready;
  pip_tag_t   disp_tag;
  pip_disp_t  disp;
  // Resolution
  logic       resol_valid;
  pip_resol_t resol;
  // Commit and flush
  logic       commit_valid;
  logic       flush_valid;
  pip_tag_t   flush_tag;
  // Completion
  logic       cpl_valid;
  pip_cpl_t   cpl;
  // Scalar arithmetic port
  logic       sreq_valid;
  logic       sreq_ready;
  pip_sreq_t  sreq;
  logic       srsp_valid;
  pip_srsp_t  srsp;
  // Ordering handshake
  logic       ord_valid;
  logic       ord_store;
  pip_tag_t   ord_tag;
  logic       ord_ready;
  // Status
  logic       mem_idle;
  logic       quiesce_req;
  logic       quiesce_ack;
  // Quiesce request as the host interface sees it: the pin or the control block's request
  // bit (driven by the harness from inside pip_top).
  logic       quiesce_req_eff;
endinterface : tb_host_if
