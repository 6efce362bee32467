export DESIGN_NAME = cw_tcm_pair
export CW_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
