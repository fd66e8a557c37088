--top-module tb_valu
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/tests/valu/valu_if.sv
dv/tests/valu/valu_item.sv
dv/tests/valu/valu_ref.sv
dv/tests/valu/valu_test.sv
dv/tests/valu/tb_valu.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
