rtl/perm/pip_perm_pkg.sv
rtl/perm/pip_perm_desc.sv
rtl/perm/pip_perm_step.sv
rtl/perm/pip_perm_rdq.sv
rtl/perm/pip_perm_rot.sv
rtl/perm/pip_perm_slide.sv
rtl/perm/pip_perm_gather.sv
rtl/perm/pip_perm_red.sv
rtl/perm/pip_perm_fcmp.sv
rtl/perm/pip_perm_fadd_core.sv
rtl/perm/pip_perm_fadd.sv
rtl/perm/pip_perm_fred_units.sv
rtl/perm/pip_perm_fred.sv
rtl/perm/pip_perm_mask.sv
rtl/perm/pip_perm_res.sv
rtl/perm/pip_perm.sv
