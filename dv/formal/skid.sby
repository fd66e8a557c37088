# pip_skid: k-induction (the test plan, "Formal"), 4-bit data.
[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS pip_skid.sv fv_skid.sv --top fv_skid -G WIDTH=4
prep -top fv_skid
# Guard: every assertion of pip_skid reached the model.
select -assert-count 4 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/pip_skid.sv
fv_skid.sv
