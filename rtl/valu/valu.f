rtl/pkg/pip_valu_pkg.sv
rtl/valu/pip_valu_padd.sv
rtl/valu/pip_valu_ext.sv
rtl/valu/pip_valu_shift.sv
rtl/valu/pip_valu_fix.sv
rtl/valu/pip_valu_lane.sv
