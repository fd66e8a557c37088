rtl/dec/pip_dec_valu.sv
rtl/dec/pip_dec_mul.sv
rtl/dec/pip_dec_fp.sv
rtl/dec/pip_dec_perm.sv
rtl/dec/pip_dec_mem.sv
rtl/dec/pip_dec_chk.sv
rtl/dec/pip_dec.sv
