// tb_wb_probe_if: internal signals of pip_wb seen by the scoreboard: the VRF write channels,
// their write progress (scoreboard entry of each write) and the allocation broadcast that
// maps a scoreboard entry to an instruction tag. Instantiated by tb_wb_probe (bound into
// pip_wb), which publishes it in tb_probe_pkg.
interface tb_wb_probe_if
  import pip_pkg::*;
(
    input logic clk
);
  pip_vrf_wr_t vrf_wr[NWCH];
  pip_wprog_t  wprog [NWCH];
  pip_alloc_t  alloc;
endinterface : tb_wb_probe_if
