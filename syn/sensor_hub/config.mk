# OpenROAD flow settings of the Sensor-Hub configuration. Macros of the RAM wrapper's rule (the
# common-cells specification, "Flop or macro"): VRF banks 8 x 72 (two fakeregfile_32x46
# each), the result queue bodies of ARITH2 and PERM (four fakeregfile_32x46 each), the LSU read
# data buffer 128 x 128 (two fakeregfile_128x64). make elab checks PIP_MACROS against them.
export PIP_CONFIG = sensor_hub
export PIP_MACROS = fakeregfile_32x46 fakeregfile_128x64
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
