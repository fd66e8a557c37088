# pip_arb_rr: k-induction (the test plan, "Formal"). Tasks: a power-of-two and an odd N, each
# advance mode.
[tasks]
n4_grant
n5_accept

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
n4_grant: read_slang -D FORMAL -U SYNTHESIS pip_arb_rr.sv fv_arb_rr.sv --top fv_arb_rr -G N=4 -G ADVANCE_ON_ACCEPT=0
n5_accept: read_slang -D FORMAL -U SYNTHESIS pip_arb_rr.sv fv_arb_rr.sv --top fv_arb_rr -G N=5 -G ADVANCE_ON_ACCEPT=1
prep -top fv_arb_rr
# Guard: every assertion of pip_arb_rr reached the model (4 + 2 + 2N).
n4_grant: select -assert-count 14 t:$check r:FLAVOR=assert %i
n5_accept: select -assert-count 16 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/pip_arb_rr.sv
fv_arb_rr.sv
