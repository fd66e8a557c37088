rtl/vrf/pip_vrf_arb.sv
rtl/vrf/pip_vrf_ctrl.sv
rtl/vrf/pip_vrf_slice.sv
