rtl/pkg/pip_lsu_seg_pkg.sv
rtl/pkg/pip_lsu_pkg.sv
rtl/lsu/pip_lsu_liq.sv
rtl/lsu/pip_lsu_eag.sv
rtl/lsu/pip_lsu_ixr.sv
rtl/lsu/pip_lsu_chk.sv
rtl/lsu/pip_lsu_pgb.sv
rtl/lsu/pip_lsu_span.sv
rtl/lsu/pip_lsu_fe.sv
rtl/lsu/pip_lsu_xlate.sv
rtl/lsu/pip_lsu_ar.sv
rtl/lsu/pip_lsu_rt.sv
rtl/lsu/pip_lsu_rdb.sv
rtl/lsu/pip_lsu_lerr.sv
rtl/lsu/pip_lsu_sdi.sv
rtl/lsu/pip_lsu_lsf.sv
rtl/lsu/pip_lsu_lda.sv
rtl/lsu/pip_lsu_ld.sv
rtl/lsu/pip_lsu_ldp.sv
rtl/lsu/pip_lsu_sil.sv
rtl/lsu/pip_lsu_st.sv
rtl/lsu/pip_lsu_ste.sv
rtl/lsu/pip_lsu_wr.sv
rtl/lsu/pip_lsu_stp.sv
rtl/lsu/pip_lsu_ord.sv
rtl/lsu/pip_lsu_res.sv
rtl/lsu/pip_lsu_cpl.sv
rtl/lsu/pip_lsu.sv
