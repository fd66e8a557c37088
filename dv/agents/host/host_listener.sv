// host_listener: receiver of the host monitor's observations, in the order the VPU applies
// them within a cycle (resolution, commit, flush, dispatch; completions first).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
virtual class host_listener;
  pure virtual function void on_reset();
  pure virtual function void on_cpl(pip_pkg::pip_cpl_t c);
  pure virtual function void on_resol(pip_pkg::pip_resol_t r);
  pure virtual function void on_commit();
  pure virtual function void on_flush(pip_pkg::pip_tag_t f);
  pure virtual function void on_disp(pip_pkg::pip_tag_t tag, pip_pkg::pip_disp_t d, bit killed);
  pure virtual function void on_ord(bit store, pip_pkg::pip_tag_t tag, bit ready);
  pure virtual function void on_status(bit mem_idle, bit quiesce_req, bit quiesce_ack,
                                       bit disp_ready);
endclass : host_listener
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
