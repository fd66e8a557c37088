pip_cfg_pkg.sv
pip_isa_pkg.sv
pip_pkg.sv
pip_secded_pkg.sv
pip_ram_pkg.sv
pip_fakeregfile_model.sv
pip_secded_enc.sv
pip_arb_age.sv
pip_ram_flop.sv
pip_ram_macro_1r1w.sv
pip_ram_1r1w.sv
pip_wb_resq.sv
pip_wb_retire.sv
pip_wb.sv
fv_wb.sv
