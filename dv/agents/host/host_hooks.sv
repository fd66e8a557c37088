// host_hooks: what the host driver asks of the system around it: the trap handler's repair of
// a faulting page before the instruction restarts, and the memory write of a scalar store.
// The environment implements them (env_hooks) on the translation agent, the AXI memory and
// the reference model together.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
virtual class host_hooks;
  pure virtual function void fix_fault(longint unsigned va, bit store);
  pure virtual function void scalar_store(longint unsigned addr, int unsigned size,
                                          logic [63:0] data);
endclass : host_hooks
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
