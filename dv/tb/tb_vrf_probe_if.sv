// tb_vrf_probe_if: VRF read requests and grants of pip_vrf_ctrl, for the benchmarks' latency
// probes. Instantiated by tb_vrf_probe (bound into pip_vrf_ctrl).
interface tb_vrf_probe_if
  import pip_pkg::*;
(
    input logic clk
);
  pip_vrf_rreq_t rreq[NRQ];
  logic          rgnt[NRQ];
endinterface : tb_vrf_probe_if
