--top-module tb_common_skid
dv/tests/common_skid/common_skid_if.sv
dv/tests/common_skid/common_skid_test.sv
dv/tests/common_skid/tb_common_skid.sv
