BUILD ?= build
BUILDS := default no_split no_rollback no_periodic_selftest
UNITS := leaf core tcm bus lockstep
TOP := cw_dcls_top
SPIKE ?= $(BUILD)/venv/bin/spike
export SPIKE
export TMPDIR ?= /tmp

.PHONY: all ci lint test unit top elab formal synth model mutants clean

all: ci

ci: lint elab test

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  verilator --lint-only -Wall -f rtl/cw_$$b.f --top-module $(TOP); \
	  echo "lint: slang $$b"; \
	  slang -q -f rtl/cw_$$b.f --top $(TOP); \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -f rtl/cw_$$b.f --top $(TOP); \
	    hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" ; \
	done

test: unit top

unit:
	@set -e; for u in $(UNITS); do \
	  echo "unit: $$u"; \
	  bash dv/unit/$$u/run.sh $(BUILD)/unit/$$u; \
	done

top:
	python3 dv/tb/run_tests.py --build-dir $(BUILD)/sim

formal:
	bash dv/formal/run.sh $(BUILD)/formal

synth:
	bash syn/run_synth.sh $(TOP) $(BUILD)/synth

model:
	bash dv/murphi/run_models.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)/elab $(BUILD)/unit $(BUILD)/sim $(BUILD)/synth $(BUILD)/murphi
