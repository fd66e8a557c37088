--top-module tb_seq
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/tests/seq/seq_if.sv
dv/tests/seq/seq_gen.sv
dv/tests/seq/seq_insn.sv
dv/tests/seq/seq_tok.sv
dv/tests/seq/seq_vrf_rd.sv
dv/tests/seq/seq_test.sv
dv/tests/seq/tb_seq.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
