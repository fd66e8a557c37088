# pip_credit_cnt: k-induction (the test plan, "Formal"). Tasks: 5 credits returned up to 3 at a
# time (count range checked), and 3 credits one at a time (counter full range).
[tasks]
c5_g2
c3_g1

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
c5_g2: read_slang -D FORMAL -U SYNTHESIS pip_credit_cnt.sv fv_credit_cnt.sv --top fv_credit_cnt -G CREDITS=5 -G GIVE_W=2
c3_g1: read_slang -D FORMAL -U SYNTHESIS pip_credit_cnt.sv fv_credit_cnt.sv --top fv_credit_cnt -G CREDITS=3 -G GIVE_W=1
prep -top fv_credit_cnt
# Guard: every assertion of pip_credit_cnt reached the model (4, and the count range where the
# counter can exceed CREDITS).
c5_g2: select -assert-count 5 t:$check r:FLAVOR=assert %i
c3_g1: select -assert-count 4 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/pip_credit_cnt.sv
fv_credit_cnt.sv
