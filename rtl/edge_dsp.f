rtl/pkg/edge_dsp/pip_cfg_pkg.sv
-f rtl/core.f
