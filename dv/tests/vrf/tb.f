--top-module tb_vrf
dv/tests/vrf/vrf_if.sv
dv/tests/vrf/secded_model.sv
dv/tests/vrf/vrf_model.sv
dv/tests/vrf/vrf_test.sv
dv/tests/vrf/vrf_reset_test.sv
dv/tests/vrf/tb_vrf.sv
