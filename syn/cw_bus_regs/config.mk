export DESIGN_NAME = cw_bus_regs
export CW_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
