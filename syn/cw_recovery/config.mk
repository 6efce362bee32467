export DESIGN_NAME = cw_recovery
export CW_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
