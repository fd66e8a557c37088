--top-module tb_perm
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/tests/seq/seq_insn.sv
dv/tests/seq/seq_tok.sv
dv/tests/seq/seq_vrf_rd.sv
dv/tests/seq/seq_gen.sv
dv/tests/perm/perm_if.sv
dv/tests/perm/perm_timing.sv
dv/tests/perm/perm_step.sv
dv/env/sb_range.sv
dv/tests/perm/perm_insn.sv
dv/tests/perm/perm_plan.sv
dv/tests/perm/perm_sb.sv
dv/tests/perm/perm_gen.sv
dv/tests/perm/perm_lat.sv
dv/tests/perm/perm_test.sv
dv/tests/perm/tb_perm.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
