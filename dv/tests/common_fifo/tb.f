--top-module tb_common_fifo
dv/tests/common_fifo/common_fifo_if.sv
dv/tests/common_fifo/common_fifo_test.sv
dv/tests/common_fifo/tb_common_fifo.sv
