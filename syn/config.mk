export PLATFORM = asap7
export DESIGN_NAME ?= cw_core
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

CW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# File lists name paths from the repository root. Nested -f lists are expanded,
# +define+ lines become defines, and other options and comments are skipped.
CW_DEFAULT_LIST := $(if $(filter cw_core%,$(DESIGN_NAME)),core.f,cw_default.f)
export CW_FILELIST ?= $(CW_ROOT)/rtl/$(CW_DEFAULT_LIST)
cw_path = $(if $(filter /%,$(1)),$(1),$(CW_ROOT)/$(1))
cw_read = $(shell sed -e 's://.*$$::' -e 's:^[[:space:]]*-[fF][[:space:]]*:@:' \
  -e '/^[[:space:]]*[-+]/d' $(1))
cw_expand = $(foreach w,$(call cw_read,$(1)),$(if $(filter @%,$(w)),$(call cw_expand,$(call cw_path,$(w:@%=%))),$(call cw_path,$(w))))
cw_defines = $(shell sed -n 's:^[[:space:]]*+define+::p' $(1)) \
  $(foreach w,$(call cw_read,$(1)),$(if $(filter @%,$(w)),$(call cw_defines,$(call cw_path,$(w:@%=%)))))
export VERILOG_FILES := $(call cw_expand,$(CW_FILELIST))
export VERILOG_DEFINES := $(addprefix -D ,$(subst +, ,$(strip $(call cw_defines,$(CW_FILELIST)))))
export VERILOG_INCLUDE_DIRS = $(CW_ROOT)/rtl/include
export SDC_FILE = $(CW_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The comparator has about 1,350 input pins and little logic behind them, so
# at the shared utilization its pin edges do not leave the detailed router room
# to converge. It gets a larger die of its own.
CW_UTILIZATION_cw_cmp := 20
export CORE_UTILIZATION ?= $(or $(CW_UTILIZATION_$(DESIGN_NAME)),40)
export PLACE_DENSITY ?= 0.60

# every macro shape the ram wrapper maps, for every top that can hold a ram
CW_ALL_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export CW_MACROS ?= $(if $(filter cw_core%,$(DESIGN_NAME)),,$(CW_ALL_MACROS))
ifneq ($(strip $(CW_MACROS)),)
# the ram wrapper instantiates the macros only under this define
export VERILOG_DEFINES += -D CW_FAKERAM
export ADDITIONAL_LEFS = $(foreach m,$(CW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(CW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif
