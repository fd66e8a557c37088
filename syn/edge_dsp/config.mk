# OpenROAD flow settings of the Edge-DSP configuration. The LSU read data buffer (64 beats of
# 256 bits) is the only RAM above the flop limit of the RAM wrapper: four fakeregfile_64x64.
export PIP_CONFIG = edge_dsp
export PIP_MACROS = fakeregfile_64x64
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
