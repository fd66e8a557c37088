--top-module tb_div
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/tests/div/div_if.sv
dv/tests/div/div_item.sv
dv/tests/div/div_gen.sv
dv/tests/div/div_ref.sv
dv/tests/div/div_corner.sv
dv/tests/div/div_vport.sv
dv/tests/div/div_sport.sv
dv/tests/div/div_test.sv
dv/tests/div/tb_div.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
