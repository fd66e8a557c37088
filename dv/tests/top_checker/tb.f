-f rtl/top/pip_top_checker.f
dv/tests/top_checker/tb_top_checker.sv
