rtl/ctrl/pip_ctrl_regs_pkg.sv
rtl/ctrl/pip_ctrl_regs.sv
rtl/ctrl/pip_ctrl_elog.sv
rtl/ctrl/pip_ctrl_perf.sv
rtl/ctrl/pip_ctrl_rdlat.sv
rtl/ctrl/pip_ctrl_cg.sv
rtl/ctrl/pip_ctrl.sv
