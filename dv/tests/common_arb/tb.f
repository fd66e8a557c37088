--top-module tb_common_arb
dv/tests/common_arb/common_arb_rr_if.sv
dv/tests/common_arb/common_arb_age_if.sv
dv/tests/common_arb/common_arb_rr_test.sv
dv/tests/common_arb/common_arb_age_test.sv
dv/tests/common_arb/tb_common_arb.sv
