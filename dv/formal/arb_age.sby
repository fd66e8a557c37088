# pip_arb_age: combinational, so induction closes at once; depth 3 puts one cycle after reset in
# the base case (the test plan, "Formal"). Tasks: the write channels' size (5 sources, 3-bit
# ages) and 8 requesters with 3-bit ages.
[tasks]
n5
n8

[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
n5: read_slang -D FORMAL -U SYNTHESIS pip_arb_age.sv fv_arb_age.sv --top fv_arb_age -G N=5 -G AGE_W=3
n8: read_slang -D FORMAL -U SYNTHESIS pip_arb_age.sv fv_arb_age.sv --top fv_arb_age -G N=8 -G AGE_W=3
prep -top fv_arb_age
# Guard: every assertion of pip_arb_age reached the model (4 + N).
n5: select -assert-count 9 t:$check r:FLAVOR=assert %i
n8: select -assert-count 12 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/pip_arb_age.sv
fv_arb_age.sv
