--top-module tb_fpmisc
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/model/pip_model_fu_pkg.sv
dv/tests/cases/fp_corner/fp_corner_reader.sv
dv/tests/fma/fp_unit_if.sv
dv/tests/fma/fp_item.sv
dv/tests/fma/fp_stim.sv
dv/tests/fma/fp_corner_replay.sv
dv/tests/fma/fp_unit_test.sv
dv/tests/fpmisc/tb_fpmisc.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
dv/model/pip_model_dpi_fu.cpp
