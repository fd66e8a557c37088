--top-module tb_common_secded
dv/tests/common_secded/common_secded_if.sv
dv/tests/common_secded/common_secded_test.sv
dv/tests/common_secded/tb_common_secded.sv
