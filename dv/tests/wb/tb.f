--top-module tb_wb
dv/tests/vrf/secded_model.sv
dv/tests/wb/wb_if.sv
dv/tests/wb/wb_model.sv
dv/tests/wb/wb_test.sv
dv/tests/wb/wb_mbist_test.sv
dv/tests/wb/tb_wb.sv
