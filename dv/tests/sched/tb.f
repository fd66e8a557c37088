--top-module tb_sched
-CFLAGS -frounding-math
dv/tests/sched/sched.vlt
dv/model/pip_model_dpi_pkg.sv
dv/tests/sched/sched_if.sv
dv/tests/sched/sched_gen.sv
dv/tests/sched/sched_ref.sv
dv/tests/sched/sched_inst.sv
dv/tests/sched/sched_chk.sv
dv/tests/sched/sched_test.sv
dv/tests/sched/tb_sched.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
