rtl/common/pip_secded_pkg.sv
rtl/common/pip_ram_pkg.sv
rtl/common/pip_fifo.sv
rtl/common/pip_skid.sv
rtl/common/pip_credit_cnt.sv
rtl/common/pip_arb_rr.sv
rtl/common/pip_arb_age.sv
rtl/common/pip_fakeram_model.sv
rtl/common/pip_fakeregfile_model.sv
rtl/common/pip_ram_macro_1rw.sv
rtl/common/pip_ram_macro_1r1w.sv
rtl/common/pip_ram_flop.sv
rtl/common/pip_ram_1r1w.sv
rtl/common/pip_ram_1rw.sv
rtl/common/pip_icg.sv
rtl/common/pip_secded_enc.sv
rtl/common/pip_secded_dec.sv
rtl/common/pip_popcount.sv
rtl/common/pip_lzc.sv
