# pip_vrf_arb: combinational, so induction closes at depth 1 (the test plan, "Formal"). The
# configuration packages give the word width (VRF_WORD_W); both configurations are proved.
[tasks]
edge_dsp
sensor_hub

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS pip_cfg_pkg.sv pip_isa_pkg.sv pip_pkg.sv pip_vrf_arb.sv fv_vrf_arb.sv --top fv_vrf_arb
prep -top fv_vrf_arb
# Guard: every assertion of pip_vrf_arb reached the model (5 + NRPORTS + 2 * NBANKS).
select -assert-count 21 t:$check r:FLAVOR=assert %i

[files]
edge_dsp: pip_cfg_pkg.sv ../../rtl/pkg/edge_dsp/pip_cfg_pkg.sv
sensor_hub: pip_cfg_pkg.sv ../../rtl/pkg/sensor_hub/pip_cfg_pkg.sv
../../rtl/pkg/pip_isa_pkg.sv
../../rtl/pkg/pip_pkg.sv
../../rtl/vrf/pip_vrf_arb.sv
fv_vrf_arb.sv
