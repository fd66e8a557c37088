// Signals of pip_perm (doc/units/perm.rst, "Ports"), driven and sampled by perm_test.
interface perm_if (
    input logic clk
);
  import pip_pkg::*;
  logic rst_n;
  logic iss_valid;
  logic iss_ready;
  pip_iss_t iss;
  pip_hz_req_t hz_req;
  pip_hz_req_t hz_nxt;  // look-ahead request (unused: the bench answers hz_req)
  logic hz_ok;
  pip_vrf_rreq_t rreq;
  logic rgnt;
  pip_vrf_rrsp_t rrsp;
  logic [pip_cfg_pkg::VLEN-1:0] v0;
  pip_res_t res;
  logic res_credit;
  logic idle;
endinterface
