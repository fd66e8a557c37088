// axi_err_range: a physical address range [lo, hi] that answers with SLVERR (2) or DECERR (3).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_err_range;
  longint unsigned       lo;
  longint unsigned       hi;
  logic            [1:0] resp;

  function new(longint unsigned l, longint unsigned h, logic [1:0] r);
    lo   = l;
    hi   = h;
    resp = r;
  endfunction
endclass : axi_err_range
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
