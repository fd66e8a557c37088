# OpenROAD flow settings of the Edge-DSP configuration. Macros of the RAM wrapper's rule (the
# common-cells specification, "Flop or macro"): VRF banks 16 x 72 (two fakeregfile_32x46
# each), the result queue bodies of ARITH1, ARITH2 and PERM (six fakeregfile_32x46 each), the
# LSU read data buffer, two banks of 128 x 256 (four fakeregfile_128x64 each). make elab checks
# PIP_MACROS against them.
export PIP_CONFIG = edge_dsp
export PIP_MACROS = fakeregfile_32x46 fakeregfile_128x64
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
