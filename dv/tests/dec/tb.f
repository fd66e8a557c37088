--top-module tb_dec
-CFLAGS -frounding-math
dv/tests/dec/dec.vlt
dv/model/pip_model_dpi_pkg.sv
dv/tests/dec/dec_if.sv
dv/tests/dec/dec_gen.sv
dv/tests/dec/dec_check.sv
dv/tests/dec/dec_test.sv
dv/tests/dec/tb_dec.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
