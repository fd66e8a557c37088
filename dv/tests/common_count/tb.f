--top-module tb_common_count
dv/tests/common_count/common_count_if.sv
dv/tests/common_count/common_popcount_test.sv
dv/tests/common_count/common_lzc_test.sv
dv/tests/common_count/tb_common_count.sv
