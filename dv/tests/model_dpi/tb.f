--top-module tb_model_dpi
-CFLAGS -frounding-math
-CFLAGS -DPIP_MODEL_DPI_TEST
dv/model/pip_model_dpi_pkg.sv
dv/tests/model_dpi/model_dpi_test.sv
dv/tests/model_dpi/tb_model_dpi.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
dv/model/test/pip_model_test.cpp
dv/model/test/pip_model_fp_test.cpp
