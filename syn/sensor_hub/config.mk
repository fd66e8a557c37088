# OpenROAD flow settings of the Sensor-Hub configuration. Every RAM is within the flop limit
# of the RAM wrapper (read data buffer 16 x 128 bits, VRF banks 8 x 72 bits): no macro.
export PIP_CONFIG = sensor_hub
export PIP_MACROS =
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
