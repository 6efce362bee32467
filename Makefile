BUILD ?= build
BUILDS := default no_split no_rollback no_periodic_selftest no_triple
UNITS := leaf core tcm bus axi lockstep recovery/ckpt recovery/logs recovery/rb
TOP := cw_dcls_top
SPIKE ?= $(abspath $(BUILD)/venv/bin/spike)
export SPIKE
export TMPDIR ?= /tmp

.PHONY: all ci lint test unit sim-models top top-builds top-triple safety split elab formal synth model mutants clean \
  campaign campaign-ci campaign-latency recovery-time ckpt-overhead device-time measure coverage coverage-report pnr pnr-island \
  gate-xstart gate-top rtl-xstart

all: ci

# One job slot per processor. The test runners and the model builds below them take their slots from
# make's jobserver, so the whole run keeps to CI_JOBS processes.
NPROC := $(shell nproc 2>/dev/null || echo 2)
CI_JOBS ?= $(NPROC)

# Verilator's makefiles compile through ccache where it is installed. A mutant copy differs from the
# tree in one line, so much of its unit's models comes from the cache.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD)/ccache)
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

# The suites run once, in their coverage builds, and the report follows them. The proofs, the
# top-level models and the campaign sample are long, so they are named first for make to start them
# first. The suites that share the top-level models start once those are built.
ci:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) -Otarget formal safety top measure unit-lockstep lint elab test mutants || \
	  status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# sources checked by verible
RTL_SOURCES = $(sort $(shell find rtl -name '*.v' -o -name '*.vh'))
FORMAT_SOURCES = $(RTL_SOURCES) $(sort $(wildcard dv/sva/*.sv dv/formal/*.sv))

lint:
	python3 dv/tests/check_regs_header.py
	bash dv/mutants/run.sh --check
	@echo "lint: verible-verilog-format"
	@command -v verible-verilog-format >/dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@test -n "$(RTL_SOURCES)" || { echo "lint: no rtl files found"; exit 1; }
	@bad=0; for f in $(FORMAT_SOURCES); do \
	  verible-verilog-format $$f | cmp -s - $$f || { echo "lint: $$f is not as verible-verilog-format writes it"; bad=1; }; \
	done; [ $$bad = 0 ]
	@echo "lint: verible-verilog-lint"
	@command -v verible-verilog-lint >/dev/null || { echo "lint: verible-verilog-lint not found"; exit 1; }
	@verible-verilog-lint --rules_config=.rules.verible_lint $(RTL_SOURCES)
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  verilator --lint-only -Wall -f rtl/cw_$$b.f --top-module $(TOP); \
	  echo "lint: slang $$b"; \
	  slang -q -f rtl/cw_$$b.f --top $(TOP); \
	done

# verible-verilog-lint on the rtl alone, which make lint also runs
.PHONY: lint-style

lint-style:
	@command -v verible-verilog-lint >/dev/null || { echo "lint-style: verible-verilog-lint not found"; exit 1; }
	@test -n "$(RTL_SOURCES)" || { echo "lint-style: no rtl files found"; exit 1; }
	verible-verilog-lint --rules_config=.rules.verible_lint $(RTL_SOURCES)

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -f rtl/cw_$$b.f --top $(TOP); \
	    hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" ; \
	done

test: unit top top-builds safety split measure

# each unit is its own target, so make -j runs them side by side
UNIT_TARGETS := $(addprefix unit-,$(UNITS))

unit: $(UNIT_TARGETS)

.PHONY: $(UNIT_TARGETS)

$(UNIT_TARGETS): unit-%:
	@echo "unit: $*"
	bash dv/unit/$*/run.sh $(BUILD)/unit/$*

# Every suite runs in a coverage build and leaves one data file per test in its own folder of
# COVERAGE_DATA, which it clears first.
COVERAGE_DATA := $(BUILD)/coverage/data

# The models of top, built ahead of the suites in a run that makes several of them. The safety and
# split benches verilate the same default model with the same flags, so their compiles come from the
# cache that this build fills. A failed build here does not hold back the suites, which build again
# and report it.
sim-models:
	-python3 dv/tb/run_tests.py --build-dir $(BUILD)/sim --coverage $(COVERAGE_DATA)/top --build-only

SUITE_GOALS := $(filter test top top-builds safety split,$(MAKECMDGOALS))
ifneq ($(filter test,$(SUITE_GOALS))$(word 2,$(SUITE_GOALS)),)
top top-builds safety split: | sim-models
endif

top:
	rm -rf $(COVERAGE_DATA)/top
	python3 dv/tb/run_tests.py --build-dir $(BUILD)/sim --coverage $(COVERAGE_DATA)/top

# the builds without an option, each running its subset of the list; shares the testbenches of top
top-builds:
	rm -rf $(COVERAGE_DATA)/top-builds
	python3 dv/tb/run_tests.py --build-dir $(BUILD)/sim --builds no_split,no_rollback,no_periodic_selftest,no_triple \
	  --coverage $(COVERAGE_DATA)/top-builds

# the whole program list in triple-core mode, outside CI; CI runs the tri_ subset of the list
top-triple:
	python3 dv/tb/run_tests.py --build-dir $(BUILD)/sim --mode triple

safety:
	rm -rf $(COVERAGE_DATA)/safety
	COVERAGE=$(abspath $(COVERAGE_DATA)/safety) bash dv/tb/safety/run.sh $(BUILD)/safety

split:
	rm -rf $(COVERAGE_DATA)/split
	COVERAGE=$(abspath $(COVERAGE_DATA)/split) bash dv/tb/split/run.sh $(BUILD)/split

# line, branch and cover-point figures of the data that the suites left
coverage-report:
	bash dv/coverage/run.sh $(BUILD)/coverage top top-builds safety split

coverage:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) -Otarget top top-builds safety split || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Fault campaign and the measured targets, each printing its figure against the target. The campaign
# and its latency run in lockstep mode, or in triple-core mode with CAMPAIGN_MODE=triple.
CAMPAIGN_JOBS ?= $(NPROC)
CAMPAIGN_MODE ?= lockstep

campaign:
	python3 dv/campaign/run_campaign.py campaign --mode $(CAMPAIGN_MODE) --build-dir $(BUILD)/campaign \
	  --jobs $(CAMPAIGN_JOBS)

campaign-ci:
	python3 dv/campaign/run_campaign.py ci --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)

campaign-latency:
	python3 dv/campaign/run_campaign.py latency --mode $(CAMPAIGN_MODE) --build-dir $(BUILD)/campaign

recovery-time:
	python3 dv/campaign/run_campaign.py recovery --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)

# the measured targets share one campaign build, so they run one after another
measure:
	python3 dv/campaign/run_campaign.py ci --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)
	python3 dv/campaign/run_campaign.py recovery --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)
	python3 dv/campaign/run_campaign.py overhead --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)

# checkpoint overhead of both modes, with the device access times of the same runs
ckpt-overhead:
	python3 dv/campaign/run_campaign.py overhead --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)

device-time:
	python3 dv/campaign/run_campaign.py device --build-dir $(BUILD)/campaign --jobs $(CAMPAIGN_JOBS)

# One target per row of the table, so that make schedules the mutants with everything else. Each
# leaves its verdict in a file, and the summary fails on a missing verdict or a mutant not killed.
MUTANT_IDS := $(shell cut -f1 dv/mutants/mutants.tsv | tail -n +2)
MUTANT_TARGETS := $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: $(MUTANT_TARGETS)

$(MUTANT_TARGETS): mutant-%:
	@mkdir -p $(BUILD)/mutants
	@rm -f $(BUILD)/mutants/$*.verdict
	@bash dv/mutants/run.sh $(BUILD)/mutants $* >$(BUILD)/mutants/$*.out 2>&1; \
	echo $$? >$(BUILD)/mutants/$*.verdict; \
	cat $(BUILD)/mutants/$*.out

# When the unit tests run in the same make, a row waits for the target that builds its models, so
# that it takes most of its objects from the cache instead of racing that target for them. A row
# whose unit fails is then not run, and the summary counts it as not killed. A top-level row on a
# build without an option waits for top-builds, which builds that model, when make runs it too.
ifneq ($(filter ci test unit,$(MAKECMDGOALS)),)
REDUCED_MODELS := $(if $(filter ci test top-builds,$(MAKECMDGOALS)),top-builds,sim-models)
MUTANT_ORDER := $(shell awk -F'\t' 'NR > 1 && $$8 ~ /^unit-/ { sub(/:.*/, "", $$8); print "mutant-" $$1 "=" $$8 } \
  NR > 1 && $$8 ~ /run_tests.py/ { print "mutant-" $$1 "=" ($$8 ~ /--filelist rtl\/cw_no_/ ? \
  "$(REDUCED_MODELS)" : "sim-models") }' dv/mutants/mutants.tsv)
$(foreach row,$(MUTANT_ORDER),$(eval $(word 1,$(subst =, ,$(row))): | $(word 2,$(subst =, ,$(row)))))
endif

mutants: $(MUTANT_TARGETS)
	@status=0; \
	bash dv/mutants/run.sh --check || status=1; \
	bash dv/mutants/run.sh --summary $(BUILD)/mutants $(MUTANT_IDS) || status=1; \
	exit $$status

formal:
	bash dv/formal/run.sh $(BUILD)/formal

# the island synthesis also writes the port budgets of the laid-out units
synth:
	bash syn/run_synth.sh $(TOP) $(BUILD)/synth

# The island and the core are past 40,000 cells, so the layout takes them unit by unit, every unit
# from the same config and SDC. The checkpoint engine is taken as its register shadow and its CSR
# buffers. Each unit's ports are timed with the budget that the island synthesis wrote, so make
# synth (TOP=cw_dcls_top) comes first, and a unit without a budget fails. The largest units are
# named first, so that they start first.
CW_BUDGET_DIR ?= $(abspath $(BUILD)/synth/budgets)
PNR_ISLAND_UNITS := cw_tcm cw_ckpt_shadow cw_skew_bank cw_cmp cw_gate cw_ckpt_csr cw_rb_ctl \
  cw_undo_log cw_replay_log cw_regs cw_axi_master cw_fault cw_apb_slave cw_wdg
PNR_CORE_UNITS := cw_core_mul cw_core_csr cw_core_wb cw_core_regfile cw_core_ckpt cw_core_mem \
  cw_core_fetch cw_core_decode cw_core_lsu cw_core_exec cw_core_alu cw_core_pmp cw_core_div \
  cw_core_rvc cw_core_ctrl
PNR_UNITS ?= $(PNR_CORE_UNITS) $(PNR_ISLAND_UNITS)

pnr:
	CW_BUDGET_DIR=$(CW_BUDGET_DIR) bash syn/run_pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# the island from hardened blocks (syn/<block>/config.mk), each laid out before the top
pnr-island:
	CW_HIERARCHY=1 bash syn/run_pnr.sh $(BUILD)/pnr-island cw_dcls_top

# x-start check of the island's synthesized netlist and of the laid-out units
# with a testbench in dv/gate; make synth and make pnr come first
GATE_UNITS ?= $(PNR_ISLAND_UNITS)
GATE_NETLISTS := $(BUILD)/synth/results/asap7/$(TOP)/base/1_2_yosys.v \
  $(foreach u,$(GATE_UNITS),$(BUILD)/pnr/results/asap7/$(u)/base/6_final.v)

gate-xstart:
	bash dv/gate/run.sh $(BUILD)/gate $(GATE_NETLISTS)

# one program on the island's synthesized netlist, loaded and checked at the ports
# (GATE_TEST, a program of dv/tests/cases with its expected access list)
GATE_TEST ?= smoke

gate-top:
	bash dv/gate/run_top.sh $(BUILD)/synth/results/asap7/$(TOP)/base/1_2_yosys.v \
	  $(BUILD)/gate/$(subst /,_,$(GATE_TEST)) $(GATE_TEST)

# the same program on the RTL of each build in Icarus, from x and with 4-state values,
# which finds sensitivity and x faults that the 2-state Verilator runs cannot
rtl-xstart:
	@set -e; for b in $(BUILDS); do \
	  echo "rtl-xstart: $$b"; \
	  bash dv/gate/run_top.sh --rtl rtl/cw_$$b.f $(BUILD)/rtl-xstart/$$b/$(subst /,_,$(GATE_TEST)) \
	    $(GATE_TEST); \
	done

model:
	bash dv/murphi/run_models.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)/elab $(BUILD)/unit $(BUILD)/sim $(BUILD)/synth $(BUILD)/murphi $(BUILD)/safety \
	  $(BUILD)/split $(BUILD)/campaign $(BUILD)/formal $(BUILD)/mutants $(BUILD)/coverage $(BUILD)/pnr \
	  $(BUILD)/pnr-island $(BUILD)/gate $(BUILD)/rtl-xstart
