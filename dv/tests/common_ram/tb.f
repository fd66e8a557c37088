--top-module tb_common_ram
dv/tests/common_ram/common_ram_if.sv
dv/tests/common_ram/common_ram_test.sv
dv/tests/common_ram/common_ram_slice_if.sv
dv/tests/common_ram/common_ram_slice_test.sv
dv/tests/common_ram/common_ram_rule.sv
dv/tests/common_ram/tb_common_ram.sv
