# one top-level test with the netlist of one unit in place of its RTL, outside CI
GATE_UNIT ?=
GATE_NETLISTS ?= build/synth
GATE_TEST ?= gate_smoke
GATE_TIMEOUT ?= 14400

.PHONY: gate_top

gate_top: export GATE_VFLAGS = $(TOP_VFLAGS)
gate_top: export GATE_SOURCES = $(filter-out dv/sva/$(GATE_UNIT)_%,$(TOP_SVA)) $(TOP_TB_SRC) $(TOP_MODEL_SRC)
gate_top:
	VERILATOR=$(VERILATOR) JOBS=$(JOBS) GATE_TIMEOUT=$(GATE_TIMEOUT) \
	  bash dv/gate/gate_top.sh "$(GATE_UNIT)" "$(GATE_NETLISTS)" "$(GATE_TEST)"
