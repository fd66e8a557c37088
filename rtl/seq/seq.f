rtl/seq/pip_seq_desc.sv
rtl/seq/pip_seq_elem.sv
rtl/seq/pip_seq_opq.sv
rtl/seq/pip_seq_ctrl.sv
rtl/seq/pip_seq_align.sv
rtl/seq/pip_seq_res.sv
rtl/seq/pip_seq_mdq.sv
rtl/seq/pip_seq.sv
