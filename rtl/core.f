rtl/pkg/pip_isa_pkg.sv
rtl/pkg/pip_pkg.sv
rtl/top/pip_cfg_check.sv
