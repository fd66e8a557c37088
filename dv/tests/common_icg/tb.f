--top-module tb_common_icg
dv/tests/common_icg/common_icg_if.sv
dv/tests/common_icg/common_icg_test.sv
dv/tests/common_icg/tb_common_icg.sv
