--top-module tb_lsu
+incdir+dv/tb
dv/tests/lsu/lsu.vlt
-CFLAGS -frounding-math
dv/model/pip_model_dpi_pkg.sv
dv/tb/tb_clk_if.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_xlate_if.sv
dv/env/tb_log.sv
dv/env/env_cfg.sv
dv/agents/host/host_item.sv
dv/agents/host/host_isa.sv
dv/agents/host/host_seq.sv
dv/agents/host/host_rand_ctx.sv
dv/agents/host/host_gen.sv
dv/agents/host/host_gen_arith.sv
dv/agents/host/host_gen_valu.sv
dv/agents/host/host_gen_unit.sv
dv/agents/host/host_gen_mask.sv
dv/agents/host/host_gen_mul.sv
dv/agents/host/host_gen_fp.sv
dv/agents/host/host_gen_perm.sv
dv/agents/host/host_gen_stride.sv
dv/agents/host/host_gen_fof.sv
dv/agents/host/host_gen_ctl.sv
dv/agents/host/host_rand_seq.sv
dv/agents/host/host_seg_gen.sv
dv/agents/axi/axi_mem.sv
dv/agents/axi/axi_burst.sv
dv/agents/axi/axi_err_range.sv
dv/agents/xlate/xlate_table.sv
dv/agents/axi/axi_slave.sv
dv/agents/axi/axi_wr_rec.sv
dv/agents/axi/axi_monitor.sv
dv/agents/xlate/xlate_agent.sv
dv/tests/lsu/lsu_if.sv
dv/tests/lsu/lsu_cfg.sv
dv/tests/lsu/lsu_ent.sv
dv/tests/lsu/lsu_ctx.sv
dv/tests/lsu/lsu_ord.sv
dv/tests/lsu/lsu_host.sv
dv/tests/lsu/lsu_sched.sv
dv/tests/lsu/lsu_hz.sv
dv/tests/lsu/lsu_vrf.sv
dv/tests/lsu/lsu_err.sv
dv/tests/lsu/lsu_wb.sv
dv/tests/lsu/lsu_seg_axi.sv
dv/tests/lsu/lsu_axi.sv
dv/tests/lsu/lsu_rand_seq.sv
dv/tests/lsu/lsu_env.sv
dv/tests/lsu/lsu_test.sv
dv/tests/lsu/lsu_dir_test.sv
dv/tests/lsu/lsu_elem_test.sv
dv/tests/lsu/lsu_perf_test.sv
dv/tests/lsu/lsu_partial_test.sv
dv/tests/lsu/lsu_stride_test.sv
dv/tests/lsu/lsu_drain_test.sv
dv/tests/lsu/lsu_fof_test.sv
dv/tests/lsu/lsu_index_test.sv
dv/tests/lsu/lsu_coal_chk.sv
dv/tests/lsu/lsu_idx_test.sv
dv/tests/lsu/lsu_seg_test.sv
dv/tests/lsu/lsu_eseg_seq.sv
dv/tests/lsu/lsu_eseg_test.sv
dv/tests/lsu/lsu_esegdir_test.sv
dv/tests/lsu/lsu_esegzero_test.sv
dv/tests/lsu/tb_lsu.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
