SHELL := /bin/bash
export TMPDIR := /tmp

TOP := fi_irx
RTL_F := rtl/fi_irx.f
BUILD := build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

UNIT_MK := $(sort $(wildcard dv/unit/*/unit.mk))
UNITS := $(patsubst dv/unit/%/unit.mk,%,$(UNIT_MK))
TEST_TARGETS := $(addprefix test_,$(UNITS)) test_pymodel $(if $(wildcard dv/tb/top.mk),test_top)

.PHONY: all lint lint_verilator lint_slang test elab synth pnr gate_check mutants clean $(TEST_TARGETS)

# units whose own tests pass, so their share of the mutant table runs in CI
MUTANT_UNITS ?= lib ctrl ingress cpml loops fft pilot ls finterp tinterp eq search ssb

all: lint elab test

lint: lint_verilator lint_slang

lint_verilator:
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP -f $(RTL_F) -f rtl/lib/macros/macros.f --top-module $(TOP)

lint_slang:
	slang -q -f $(RTL_F) -f rtl/lib/macros/macros.f --top $(TOP)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	bash scripts/check_elab.sh $(BUILD)/elab/elab.log

test:
	bash scripts/run_tests.sh $(JOBS) $(TEST_TARGETS)

synth:
	bash syn/synth.sh $(if $(UNIT),$(UNIT),fi_irx)

pnr:
	bash syn/pnr.sh

gate_check:
	bash syn/gate_check.sh

mutants:
	MUTANT_JOBS=$(JOBS) bash scripts/mutants_run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

include $(UNIT_MK)
include dv/pymodel/pymodel.mk
-include dv/tb/top.mk
include dv/gate/gate_top.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
