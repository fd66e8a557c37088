// apb_item: one APB4 access and its response.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class apb_item;
  bit                 write;
  logic        [11:0] addr;
  logic        [31:0] wdata;
  logic        [ 3:0] strb;
  logic        [ 2:0] prot;
  // Response
  logic        [31:0] rdata;
  bit                 slverr;
  int unsigned        wait_cycles;  // access-phase cycles before PREADY
  bit                 done;
endclass : apb_item
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
