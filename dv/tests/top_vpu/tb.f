--top-module tb_top_vpu
+incdir+dv/tb
--coverage-user
dv/model/pip_model_dpi_pkg.sv
dv/model/pip_model_scalar_pkg.sv
dv/tb/tb_clk_if.sv
dv/tb/tb_host_if.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_xlate_if.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_wb_probe_if.sv
dv/tb/tb_vrf_probe_if.sv
dv/tb/tb_bus_probe_if.sv
dv/tb/tb_probe_pkg.sv
dv/tests/top_vpu/tb_mbist_if.sv
dv/tb/tb_wb_probe.sv
dv/tb/tb_vrf_probe.sv
dv/tb/tb_bus_probe.sv
dv/tests/top_vpu/tb_lane_clk_pkg.sv
dv/tests/top_vpu/tb_lane_clk_probe.sv
dv/tests/top_vpu/tb_unit_clk_probe.sv
-f rtl/top/pip_top_checker.f
dv/tb/tb_harness.sv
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
dv/agents/host/host_cover_seq.sv
dv/agents/host/host_trace_seq.sv
dv/agents/host/host_hooks.sv
dv/agents/host/host_listener.sv
dv/agents/host/host_monitor.sv
dv/agents/host/host_sreq_item.sv
dv/agents/host/host_sreq_gen.sv
dv/agents/host/host_sreq_driver.sv
dv/agents/host/host_sreq_monitor.sv
dv/agents/host/host_driver.sv
dv/agents/axi/axi_mem.sv
dv/agents/axi/axi_err_range.sv
dv/agents/axi/axi_burst.sv
dv/agents/axi/axi_slave.sv
dv/agents/xlate/xlate_table.sv
dv/agents/xlate/xlate_agent.sv
dv/agents/axi/axi_wr_rec.sv
dv/agents/axi/axi_monitor.sv
dv/agents/apb/apb_item.sv
dv/agents/apb/apb_driver.sv
dv/env/sb_ent.sv
dv/env/seg_coverage.sv
dv/env/coverage.sv
dv/env/env_hooks.sv
dv/env/scoreboard.sv
dv/env/probe_monitor.sv
dv/env/env.sv
dv/tests/top_vpu/test_base.sv
dv/tests/top_vpu/test_rand.sv
dv/tests/top_vpu/test_directed.sv
dv/tests/top_vpu/rd_lat_monitor.sv
dv/tests/top_vpu/test_ctrl.sv
dv/tests/top_vpu/test_clkgate.sv
dv/tests/top_vpu/test_cover.sv
dv/tests/top_vpu/test_trace.sv
dv/tests/top_vpu/test_bench.sv
dv/tests/top_vpu/test_bench_vadd.sv
dv/tests/top_vpu/test_bench_vle.sv
dv/tests/top_vpu/test_bench_chain.sv
dv/tests/top_vpu/test_directed_fp.sv
dv/tests/top_vpu/test_bench_vfmacc.sv
dv/tests/top_vpu/test_bench_sfma.sv
dv/tests/top_vpu/test_bench_bank.sv
dv/tests/top_vpu/test_perm_ecc.sv
dv/tests/top_vpu/test_rand_elem.sv
dv/tests/top_vpu/test_rand_seg.sv
dv/tests/top_vpu/test_bench_perm.sv
dv/tests/top_vpu/test_bench_red.sv
dv/tests/top_vpu/test_bench_stride.sv
dv/tests/top_vpu/test_bench_index.sv
dv/tests/top_vpu/test_bench_seg.sv
dv/tests/top_vpu/test_seg_chain.sv
dv/tests/top_vpu/test_mbist.sv
dv/tests/top_vpu/test_scan.sv
dv/tests/top_vpu/test_fred_noact.sv
dv/tests/top_vpu/test_cg_flush.sv
dv/tests/top_vpu/test_lsu_dir.sv
dv/tests/top_vpu/test_lsu_idle.sv
dv/tests/top_vpu/test_lsu_stcpl.sv
dv/tests/top_vpu/test_lsu_stop.sv
dv/tests/top_vpu/test_lsu_lerr.sv
dv/tests/top_vpu/test_lsu_tagreuse_mon.sv
dv/tests/top_vpu/test_lsu_tagreuse.sv
dv/tests/top_vpu/test_lsu_tagreuse_kill.sv
dv/tests/top_vpu/test_factory.sv
dv/tests/top_vpu/tb_top_vpu.sv
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_mem.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_dpi.cpp
dv/model/pip_model_scalar.cpp
dv/env/tb_cov.cpp
