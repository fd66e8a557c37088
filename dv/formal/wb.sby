# pip_wb allocation and credits: k-induction (the test plan, "Formal"). The harness's invariants
# per source (dv/formal/fv_wb.sv: occupancy, body pointers, credit conservation, the watched
# token's record in its queue slot) make pip_wb's assertions inductive: depth 2, smtbmc. The
# design is read as synthesized (SYNTHESIS defined, so the queue and retirement checks are left
# out) with pip_wb's checks enabled by FORMAL.
[tasks]
edge_dsp
sensor_hub

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f fv_wb.f --top fv_wb
prep -top fv_wb
# Guard: every assertion reached the model (pip_wb's: 8 per source, 3 per write channel; the
# harness's invariants: 4 per source).
select -assert-count 72 t:$check r:FLAVOR=assert %i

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
