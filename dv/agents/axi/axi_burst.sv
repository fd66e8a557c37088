// axi_burst: one accepted AXI4 read or write burst in the slave agent.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_burst;
  logic            [pip_pkg::AXI_ID_W-1:0] id;
  longint unsigned                         addr;
  int unsigned                             len;  // beats - 1
  int unsigned                             size;  // log2 bytes per beat
  longint unsigned                         due;  // first beat (read) or response (write) not before
  longint unsigned                         accepted;  // cycle of the address handshake
  int unsigned                             beat;  // next beat to send or receive
  logic            [                  1:0] resp;
  bit                                      data_done;  // write: every beat received

  // Address of beat i of an INCR burst (AXI4 specification, A3.4.2).
  function longint unsigned beat_addr(int unsigned i);
    longint unsigned bytes = 64'd1 << size;
    if (i == 0) return addr;
    return (addr & ~(bytes - 1)) + longint'(i) * bytes;
  endfunction
endclass : axi_burst
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
