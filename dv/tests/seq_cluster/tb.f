--top-module tb_seq_cluster
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/model/pip_model_fu_pkg.sv
dv/tests/seq/seq_if.sv
dv/tests/seq/seq_gen.sv
dv/tests/seq/seq_insn.sv
dv/tests/seq/seq_tok.sv
dv/tests/seq/seq_vrf_rd.sv
dv/tests/seq/seq_test.sv
dv/tests/seq_cluster/cl_if.sv
dv/tests/seq_cluster/cl_fpval.sv
dv/tests/imul/imul_item.sv
dv/tests/imul/imul_ref.sv
dv/tests/div/div_item.sv
dv/tests/div/div_ref.sv
dv/env/sb_range.sv
dv/tests/seq_cluster/cl_insn.sv
dv/tests/seq_cluster/cl_sb.sv
dv/tests/seq_cluster/cl_gen.sv
dv/tests/seq_cluster/cl_scalar.sv
dv/tests/seq_cluster/cl_test.sv
dv/tests/seq_cluster/tb_seq_cluster.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
dv/model/pip_model_dpi_fu.cpp
