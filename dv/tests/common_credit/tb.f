--top-module tb_common_credit
dv/tests/common_credit/common_credit_if.sv
dv/tests/common_credit/common_credit_test.sv
dv/tests/common_credit/tb_common_credit.sv
