// Signals of pip_seq (channel ARITH0), driven and sampled by seq_test. The functional-unit
// buses are connected inside tb_seq to the pip_valu_lane instances.
interface seq_if (
    input logic clk
);
  import pip_pkg::*;
  logic rst_n;
  logic iss_valid;
  logic iss_ready;
  pip_iss_t iss;
  pip_hz_req_t hz_req;
  pip_hz_req_t hz_nxt;  // look-ahead request (the benches answer from hz_req)
  logic hz_ok;
  pip_vrf_rreq_t rreq[NROLES];
  logic rgnt[NROLES];
  pip_vrf_rrsp_t rrsp[NROLES];
  logic [pip_cfg_pkg::VLEN-1:0] v0;
  pip_res_t res;
  logic res_credit;
  logic idle;
  logic fu_req_valid;  // lane 0 request valid (latency check)
endinterface
