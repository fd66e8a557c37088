--top-module tb_spike_model
dv/tests/spike_model/tb_spike_model.sv
dv/spike/model_vs_spike.cpp
dv/model/pip_model.cpp
dv/model/pip_model_decode.cpp
dv/model/pip_model_exec.cpp
dv/model/pip_model_fp.cpp
dv/model/pip_model_mem.cpp
