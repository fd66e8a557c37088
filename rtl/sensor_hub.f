rtl/pkg/sensor_hub/pip_cfg_pkg.sv
-f rtl/core.f
