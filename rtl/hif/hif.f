rtl/hif/pip_hif_ctrl.sv
rtl/hif/pip_hif.sv
