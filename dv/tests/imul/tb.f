--top-module tb_imul
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/tests/imul/imul_if.sv
dv/tests/imul/imul_item.sv
dv/tests/imul/imul_ref.sv
dv/tests/imul/imul_test.sv
dv/tests/imul/tb_imul.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
