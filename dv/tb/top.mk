TOP_BUILD := build/top
TOP_SIM := $(TOP_BUILD)/obj/Vtb_top
TOP_TB_SRC := dv/tb/fi_tb_if.sv dv/tb/fi_tb_pkg.sv dv/tb/tb_top.sv
TOP_TB_INC := $(wildcard dv/tb/*.svh)
TOP_MODEL_HDR := $(wildcard dv/model/*.h)
TOP_MODEL_SRC := $(filter-out dv/model/seqdump.cpp dv/model/model_check.cpp dv/model/replay.cpp,$(wildcard dv/model/*.cpp))
TOP_SVA := $(sort $(wildcard dv/sva/*.sv))
TOP_RTL_DEPS := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/*/*.vh rtl/lib/macros/*.v)
TOP_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_top \
  +incdir+rtl/include +incdir+dv/tb -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model"

.PHONY: test_top build_top evm_floor cover_top impl_loss

$(TOP_SIM): $(TOP_TB_SRC) $(TOP_TB_INC) $(TOP_MODEL_SRC) $(TOP_MODEL_HDR) $(TOP_SVA) $(TOP_RTL_DEPS)
	mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) -j $(JOBS) -Mdir $(TOP_BUILD)/obj -o Vtb_top \
	  -f $(RTL_F) -f rtl/lib/macros/macros.f $(TOP_SVA) $(TOP_TB_SRC) $(TOP_MODEL_SRC) \
	  >$(TOP_BUILD)/build.log 2>&1 || (tail -n 40 $(TOP_BUILD)/build.log; false)

$(TOP_BUILD)/seqdump: dv/model/seqdump.cpp dv/model/wave_seq.cpp dv/model/wave_build.cpp $(TOP_MODEL_HDR)
	mkdir -p $(TOP_BUILD)
	g++ -O2 -std=c++17 -Wall -o $@ dv/model/seqdump.cpp dv/model/wave_seq.cpp dv/model/wave_build.cpp

$(TOP_BUILD)/model_check: dv/model/model_check.cpp $(TOP_MODEL_SRC) $(TOP_MODEL_HDR)
	mkdir -p $(TOP_BUILD)
	g++ -O2 -std=c++17 -Wall -Idv/model -o $@ dv/model/model_check.cpp $(TOP_MODEL_SRC)

$(TOP_BUILD)/replay: dv/model/replay.cpp $(TOP_MODEL_SRC) $(TOP_MODEL_HDR)
	mkdir -p $(TOP_BUILD)
	g++ -O2 -std=c++17 -Wall -Idv/model -o $@ dv/model/replay.cpp $(TOP_MODEL_SRC)

build_top: $(TOP_SIM) $(TOP_BUILD)/seqdump $(TOP_BUILD)/model_check $(TOP_BUILD)/replay

# TESTS="a b" runs only the named tests
test_top:
	$(PYTHON) dv/tb/run_tests.py --jobs $(JOBS) $(if $(TESTS),--only $(TESTS))

# the EVM floor target on the bit-true model, outside CI
evm_floor: $(TOP_BUILD)/model_check
	$(TOP_BUILD)/model_check floor

# implementation loss of the bit-true model against the double model, outside CI
impl_loss: $(TOP_BUILD)/replay
	mkdir -p build/pymodel/impl_loss
	OMP_NUM_THREADS=1 $(PYTHON) dv/pymodel/accuracy.py loss --jobs $(JOBS) --replay $(TOP_BUILD)/replay \
	  --out build/pymodel/impl_loss

# cover points of the test plan: the random seeds and the directed tests that reach the rest
COVER_BUILD := build/top_cover
COVER_SIM := $(COVER_BUILD)/obj/Vtb_top
COVER_TESTS := random_1 random_2 random_3 random_4 random_5 random_numerology random_flush \
  random_reset commit_random status_cover reg_commit commit_fuzz hold_late flush_front flush_holdoff \
  reset_jobs reset_traffic page_overflow deadlock_two meas_drop pdsch_r4_perre acq_ssb \
  flush_streaming reset_queued pbch_holdoff kernel_one_prb bundle_carrier place_random \
  epoch_pending_flush

$(COVER_SIM): $(TOP_TB_SRC) $(TOP_TB_INC) $(TOP_MODEL_SRC) $(TOP_MODEL_HDR) $(TOP_SVA) $(TOP_RTL_DEPS)
	mkdir -p $(COVER_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) --coverage-user -j $(JOBS) -Mdir $(COVER_BUILD)/obj -o Vtb_top \
	  -f $(RTL_F) -f rtl/lib/macros/macros.f $(TOP_SVA) $(TOP_TB_SRC) $(TOP_MODEL_SRC) \
	  >$(COVER_BUILD)/build.log 2>&1 || (tail -n 40 $(COVER_BUILD)/build.log; false)

# failing tests still count for coverage, so only the data file decides the result
cover_top: $(COVER_SIM)
	rm -rf $(COVER_BUILD)/data $(COVER_BUILD)/coverage.dat
	mkdir -p $(COVER_BUILD)/data
	-$(PYTHON) dv/tb/run_tests.py --cover $(COVER_BUILD) --jobs $(JOBS) --only $(COVER_TESTS)
	verilator_coverage --write $(COVER_BUILD)/coverage.dat $(COVER_BUILD)/data/*.dat
	$(PYTHON) dv/tb/cover_report.py $(COVER_BUILD)/coverage.dat
