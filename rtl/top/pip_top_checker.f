// Boundary checker of pip_top (simulation only, never synthesized): compile after the
// configuration's file list (rtl/edge_dsp.f or rtl/sensor_hub.f) and bind it to pip_top, see
// doc/integration.rst, "Boundary checker".
rtl/top/pip_top_checker.sv
