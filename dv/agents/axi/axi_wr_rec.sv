// axi_wr_rec: one write burst as the AXI ports show it, recorded by axi_monitor: its AW order
// number (from 0 after reset), AWID, byte range, the addresses of its strobed bytes in W beat
// order (only with the monitor's keep_wfull), and the access that a listener gave it (owner,
// -1 while none; the top-level scoreboard puts the model's instruction number of the store).
// The linter's usage analysis does not follow class members that are read or written through
// object handles: its unused/undriven warnings are waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_wr_rec;
  longint unsigned n;
  logic [pip_pkg::AXI_ID_W-1:0] id;
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned strb_byte[$];
  longint owner = -1;
endclass : axi_wr_rec
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
