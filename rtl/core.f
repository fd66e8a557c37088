rtl/pkg/pip_isa_pkg.sv
rtl/pkg/pip_pkg.sv
-f rtl/common/common.f
rtl/top/pip_cfg_check.sv
