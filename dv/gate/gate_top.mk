# one top-level test with the netlist of one unit in place of its RTL, outside CI
GATE_UNIT ?=
GATE_NETLISTS ?= build/synth
GATE_PARTS ?= all
GATE_TEST ?= gate_smoke
GATE_TIMEOUT ?= 14400
GATE_REUSE ?= 0

.PHONY: gate_top

gate_top: export GATE_VFLAGS = $(TOP_VFLAGS)
# the epoch checker of fi_irx reads registers inside fi_ctrl, fi_loops and fi_ls,
# which a netlist of one of them no longer has by name
GATE_EPOCH_UNITS := fi_ctrl fi_loops fi_ls
gate_top: export GATE_SOURCES = $(filter-out dv/sva/$(GATE_UNIT)_% $(if $(filter $(GATE_UNIT),$(GATE_EPOCH_UNITS)),dv/sva/fi_irx_epoch_sva.sv),$(TOP_SVA)) $(TOP_TB_SRC) $(TOP_MODEL_SRC)
gate_top:
	VERILATOR=$(VERILATOR) JOBS=$(JOBS) GATE_TIMEOUT=$(GATE_TIMEOUT) GATE_REUSE=$(GATE_REUSE) \
	  bash dv/gate/gate_top.sh "$(GATE_UNIT)" "$(GATE_NETLISTS)" "$(GATE_TEST)" "$(GATE_PARTS)"
