# pip_wb allocation and credits: bounded proof (the test plan, "Formal"). k-induction does not
# close without the result queues' occupancy, which pip_wb_resq does not show. Depth 16: the
# reset cycle, RESQ_DEPTH_MAX = 12 pushes (the PERM queue, VRF_RD_LAT + 9) that fill the deepest
# queue, then its pop, the credit pulse and the source's next push (the deepest state of the
# credit loop). The design is read as
# synthesized (SYNTHESIS defined, so the queue and retirement checks are left out) with pip_wb's
# checks enabled by FORMAL.
[tasks]
edge_dsp
sensor_hub

[options]
mode bmc
depth 16
timeout 900

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f fv_wb.f --top fv_wb
prep -top fv_wb
# Guard: every assertion of pip_wb reached the model (8 per source, 3 per write channel).
select -assert-count 52 t:$check r:FLAVOR=assert %i

[files]
edge_dsp: pip_cfg_pkg.sv ../../rtl/pkg/edge_dsp/pip_cfg_pkg.sv
sensor_hub: pip_cfg_pkg.sv ../../rtl/pkg/sensor_hub/pip_cfg_pkg.sv
../../rtl/pkg/pip_isa_pkg.sv
../../rtl/pkg/pip_pkg.sv
../../rtl/common/pip_secded_pkg.sv
../../rtl/common/pip_ram_pkg.sv
../../rtl/common/pip_fakeregfile_model.sv
../../rtl/common/pip_secded_enc.sv
../../rtl/common/pip_arb_age.sv
../../rtl/common/pip_ram_flop.sv
../../rtl/common/pip_ram_macro_1r1w.sv
../../rtl/common/pip_ram_1r1w.sv
../../rtl/wb/pip_wb_resq.sv
../../rtl/wb/pip_wb_retire.sv
../../rtl/wb/pip_wb.sv
fv_wb.sv
fv_wb.f
