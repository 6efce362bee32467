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
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(CW_MACRO_LIBS) $(CW_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(CW_MACRO_LIBS) $(CW_BLOCK_BC_LIBS)

# The comparator has about 1,350 input pins and little logic behind them. At
# the shared settings its cells pack into the middle of the die, where every
# input net converges, and detailed routing does not converge on M2. It gets a
# larger die and a placement density that spreads the cells over it.
CW_UTILIZATION_cw_cmp := 20
CW_DENSITY_cw_cmp := 0.30

# The alarm rails and the self-test windows leave the comparator from flops
# with a budget of 200 ps beyond their synthesized delay, so the clock enters
# beside those outputs and the tree is kept shallow as in the TCM.
CW_IO_CONSTRAINTS_cw_cmp := $(CW_ROOT)/syn/cw_cmp_pins.tcl
CW_CTS_ARGS_cw_cmp = $(CW_CTS_ARGS_cw_tcm)

# Some units have more pins than the perimeter of a die at the shared
# utilization can place (the checkpoint tap unit about 5,500 around 840 um2
# of cells, the skew bank about 5,200 around 3,300 um2), so their dies are
# sized by the pins.
CW_UTILIZATION_cw_core_ckpt := 4
CW_DENSITY_cw_core_ckpt := 0.30
CW_UTILIZATION_cw_core_csr := 18
CW_UTILIZATION_cw_core_mem := 25
CW_UTILIZATION_cw_core_wb := 30
CW_UTILIZATION_cw_skew_bank := 18

# The register file drives its 1,984 state bits to the checkpoint tap, and at
# the shared utilization its detailed routing does not converge around the read
# multiplexers, so it gets a larger die.
CW_UTILIZATION_cw_core_regfile := 25
CW_DENSITY_cw_core_regfile := 0.45

# The TCM's eight macros sit in two rows of four with their clock pins facing
# a band of logic between the rows, and the clock enters at the middle of the
# band. At the shared utilization the macro placer spread them over a square
# die with their clock pins at opposite ends, and the clock reached them through
# unbuffered wires over the macros, 420 to 640 ps after the edge at the port.
# The tree is built from mid-sized buffers in larger clusters, which keeps the
# insertion delay of the flops down.
CW_DIE_AREA_cw_tcm := 0 0 110 425
CW_CORE_AREA_cw_tcm := 1.08 1.08 108.92 423.92
CW_MACRO_PLACEMENT_cw_tcm := $(CW_ROOT)/syn/cw_tcm_macros.tcl
CW_IO_CONSTRAINTS_cw_tcm := $(CW_ROOT)/syn/cw_tcm_pins.tcl
CW_CTS_ARGS_cw_tcm := -sink_clustering_enable -repair_clock_nets -sink_clustering_size 30 \
  -sink_clustering_max_diameter 100 -distance_between_buffers 40 \
  -buf_list {BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R}

# The AXI master and the two recovery logs drive most outputs straight from
# flops, and the port budget leaves such an output 200 ps after the edge for
# the unit's own clock tree, the flop and the output buffer. The default tree
# reaches their flops 145 to 185 ps after the edge at the slow corner. Larger
# clusters of BUFx16f buffers bring that down to about 110 ps in the AXI
# master. The logs also leave the macro insertion delay out of the balancing,
# which brings the undo log to about 135 ps and the replay log to about 150 ps.
CW_CTS_ARGS_cw_axi_master := -sink_clustering_enable -repair_clock_nets -sink_clustering_size 30 \
  -sink_clustering_max_diameter 60 -buf_list {BUFx16f_ASAP7_75t_R}
CW_CTS_ARGS_cw_undo_log := -sink_clustering_enable -repair_clock_nets -sink_clustering_size 25 \
  -sink_clustering_max_diameter 40 -buf_list {BUFx16f_ASAP7_75t_R} -no_insertion_delay
CW_CTS_ARGS_cw_replay_log := $(CW_CTS_ARGS_cw_undo_log)

# The commit gate, the rollback controller and the register block have the same
# flop-driven outputs, behind default trees of about 160 ps.
CW_CTS_ARGS_cw_gate = $(CW_CTS_ARGS_cw_axi_master)
CW_CTS_ARGS_cw_rb_ctl = $(CW_CTS_ARGS_cw_axi_master)
CW_CTS_ARGS_cw_regs = $(CW_CTS_ARGS_cw_axi_master)

ifneq ($(CW_DIE_AREA_$(DESIGN_NAME)),)
export DIE_AREA ?= $(CW_DIE_AREA_$(DESIGN_NAME))
export CORE_AREA ?= $(CW_CORE_AREA_$(DESIGN_NAME))
else
export CORE_UTILIZATION ?= $(or $(CW_UTILIZATION_$(DESIGN_NAME)),40)
endif
export PLACE_DENSITY ?= $(or $(CW_DENSITY_$(DESIGN_NAME)),0.60)
ifneq ($(CW_MACRO_PLACEMENT_$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL ?= $(CW_MACRO_PLACEMENT_$(DESIGN_NAME))
endif
ifneq ($(CW_IO_CONSTRAINTS_$(DESIGN_NAME)),)
export IO_CONSTRAINTS ?= $(CW_IO_CONSTRAINTS_$(DESIGN_NAME))
endif
ifneq ($(CW_CTS_ARGS_$(DESIGN_NAME)),)
export CTS_ARGS ?= $(CW_CTS_ARGS_$(DESIGN_NAME))
endif

# The island and the core are synthesized with every laid-out unit kept as its
# own module, so that the timing at each unit's ports can be read off the
# parent. Smaller modules are flattened into their parent.
CW_LAYOUT_UNITS := cw_rb_ctl cw_undo_log cw_gate cw_cmp cw_replay_log cw_fault cw_ckpt_shadow \
  cw_ckpt_csr cw_tcm cw_axi_master cw_regs cw_skew_bank cw_apb_slave cw_wdg cw_core_alu \
  cw_core_ckpt cw_core_csr cw_core_ctrl cw_core_decode cw_core_div cw_core_exec cw_core_fetch \
  cw_core_lsu cw_core_mem cw_core_mul cw_core_pmp cw_core_regfile cw_core_rvc cw_core_wb
ifneq ($(filter cw_dcls_top_ cw_core_,$(DESIGN_NAME)_$(CW_HIERARCHY)),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
# The slang frontend names every instance's module after its path
# (cw_gate$cw_dcls_top.u_bus.u_gate), so the names to keep are read from the
# canonical netlist that the first synthesis step writes.
cw_space := $(subst ,, )
CW_CANONICAL = $(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
export SYNTH_KEEP_MODULES = $(if $(wildcard $(CW_CANONICAL)),$(shell sed -n \
  's/^module \\\(\($(subst $(cw_space),\|,$(strip $(CW_LAYOUT_UNITS)))\)\$$.*\)$$/\1/p' $(CW_CANONICAL)))
endif

# every macro shape the ram wrapper maps, for every top that can hold a ram
CW_ALL_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export CW_MACROS ?= $(if $(filter cw_core%,$(DESIGN_NAME)),,$(CW_ALL_MACROS))
ifneq ($(strip $(CW_MACROS)),)
# the ram wrapper instantiates the macros only under this define
export VERILOG_DEFINES += -D CW_FAKERAM
export ADDITIONAL_LEFS = $(foreach m,$(CW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
CW_MACRO_LIBS = $(foreach m,$(CW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LIBS = $(CW_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# island blocks
# A block is laid out under the island's name with routing up to M5 and its
# power grid brought out on M5, so the island's M6 straps can cross it.
ifeq ($(CW_BLOCK),1)
export DESIGN_NICKNAME = cw_dcls_top_$(DESIGN_NAME)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(CW_ROOT)/syn/block_pdn.tcl
# The flow's BLOCKS rules take a typical timing view of every block, so the
# abstract step writes one from the slow libraries beside the two corner views.
ifneq ($(filter do-generate_abstract,$(MAKECMDGOALS)),)
export CORNERS = WC BC typ
export TYP_LIB_FILES = $(WC_LIB_FILES)
endif
endif

# island from hardened blocks
# Every ram sits inside a block, because the island's power grid reaches block
# pins on M5 but not fakeram pins on M4. The macro halo keeps the cores
# apart, and the layout report checks their distance against the minimum.
CW_ISLAND_BLOCKS := cw_core cw_tcm_pair cw_recovery cw_bus_regs
# smallest gap between any two cores, in um
export CW_CORE_DISTANCE_MIN = 20
ifeq ($(DESIGN_NAME)_$(CW_HIERARCHY),cw_dcls_top_1)
export BLOCKS = $(CW_ISLAND_BLOCKS)
CW_BLOCK_VIEWS = $(foreach b,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(b)/$(FLOW_VARIANT)/$(b))
CW_BLOCK_WC_LIBS = $(addsuffix _WC.lib,$(CW_BLOCK_VIEWS))
CW_BLOCK_BC_LIBS = $(addsuffix _BC.lib,$(CW_BLOCK_VIEWS))
export MACRO_PLACE_HALO = 10 10
endif
