--top-module tb_hif
-CFLAGS -frounding-math
dv/tests/hif/hif.vlt
dv/model/pip_model_dpi_pkg.sv
dv/tests/hif/hif_if.sv
dv/tests/sched/sched_gen.sv
dv/tests/hif/hif_ref.sv
dv/tests/hif/hif_lsu.sv
dv/tests/hif/hif_host.sv
dv/tests/hif/hif_test.sv
dv/tests/hif/tb_hif.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
