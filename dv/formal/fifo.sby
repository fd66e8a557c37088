# pip_fifo: k-induction (the test plan, "Formal"). Tasks: DEPTH 1, 3 (not a power of two)
# and 4, each without and with fall-through; 4-bit data.
[tasks]
d1_ft0
d1_ft1
d3_ft0
d3_ft1
d4_ft0
d4_ft1

[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
d1_ft0: read_slang -D FORMAL -U SYNTHESIS pip_fifo.sv fv_fifo.sv --top fv_fifo -G DEPTH=1 -G FALL_THROUGH=0
d1_ft1: read_slang -D FORMAL -U SYNTHESIS pip_fifo.sv fv_fifo.sv --top fv_fifo -G DEPTH=1 -G FALL_THROUGH=1
d3_ft0: read_slang -D FORMAL -U SYNTHESIS pip_fifo.sv fv_fifo.sv --top fv_fifo -G DEPTH=3 -G FALL_THROUGH=0
d3_ft1: read_slang -D FORMAL -U SYNTHESIS pip_fifo.sv fv_fifo.sv --top fv_fifo -G DEPTH=3 -G FALL_THROUGH=1
d4_ft0: read_slang -D FORMAL -U SYNTHESIS pip_fifo.sv fv_fifo.sv --top fv_fifo -G DEPTH=4 -G FALL_THROUGH=0
d4_ft1: read_slang -D FORMAL -U SYNTHESIS pip_fifo.sv fv_fifo.sv --top fv_fifo -G DEPTH=4 -G FALL_THROUGH=1
prep -top fv_fifo
# Guard: every assertion of pip_fifo reached the model (7, and the count range where the
# counter can exceed DEPTH).
d1_ft0: select -assert-count 7 t:$check r:FLAVOR=assert %i
d1_ft1: select -assert-count 7 t:$check r:FLAVOR=assert %i
d3_ft0: select -assert-count 7 t:$check r:FLAVOR=assert %i
d3_ft1: select -assert-count 7 t:$check r:FLAVOR=assert %i
d4_ft0: select -assert-count 8 t:$check r:FLAVOR=assert %i
d4_ft1: select -assert-count 8 t:$check r:FLAVOR=assert %i

[files]
../../rtl/common/pip_fifo.sv
fv_fifo.sv
