# OpenROAD flow settings of the Edge-DSP configuration. Macros of the RAM wrapper's policy
# (the common-cells specification, "Flop or macro"): VRF banks 16 x 72 (two fakeregfile_32x46
# each), the result queue bodies of ARITH1, ARITH2 and PERM (six fakeregfile_32x46 each), the
# LSU read data buffer 64 x 256 (four fakeregfile_64x64).
export PIP_CONFIG = edge_dsp
export PIP_MACROS = fakeregfile_32x46 fakeregfile_64x64
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
