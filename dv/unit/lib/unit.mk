# leaf modules: make test_lib, lint_lib, elab_lib from the repository root

LIB_BUILD := build/lib
LIB_TOPS := fi_fifo fi_reg_slice fi_ram_sp fi_ram_1r1w fi_cmul fi_cordic fi_recip fi_norm fi_gold

# parameter sets checked by lint_lib and elab_lib
LIB_PARAMS := \
  "fi_fifo" \
  "fi_fifo -GWIDTH=100 -GDEPTH_LOG2=8" \
  "fi_fifo -GWIDTH=8 -GDEPTH_LOG2=1" \
  "fi_reg_slice -GWIDTH=1" \
  "fi_ram_sp" \
  "fi_ram_sp -GWIDTH=128 -GDEPTH=3276 -GADDR_W=12" \
  "fi_ram_sp -GWIDTH=16 -GDEPTH=64 -GADDR_W=6" \
  "fi_ram_sp -GWIDTH=300 -GDEPTH=100 -GADDR_W=7" \
  "fi_ram_1r1w" \
  "fi_ram_1r1w -GWIDTH=128 -GDEPTH=3276 -GADDR_W=12" \
  "fi_ram_1r1w -GWIDTH=16 -GDEPTH=64 -GADDR_W=6" \
  "fi_cmul" \
  "fi_cmul -GA_W=18 -GB_W=12 -GOUT_W=20 -GSHIFT=10" \
  "fi_cordic" \
  "fi_cordic -GVECTORING=1" \
  "fi_cordic -GW=16 -GITER=18 -GANGLE_W=20" \
  "fi_recip" \
  "fi_recip -GW=18" \
  "fi_norm" \
  "fi_norm -GW=48 -GSHIFT_W=6" \
  "fi_gold"

.PHONY: test_lib lint_lib elab_lib

test_lib:
	bash dv/unit/lib/run_lib.sh

lint_lib:
	@status=0; for set in $(LIB_PARAMS); do \
	  top=$${set%% *}; params=$${set#$$top}; \
	  verilator --lint-only -Wall -f rtl/lib/lib.f -f rtl/lib/macros/macros.f \
	    --top-module $$top $$params || status=1; \
	done; exit $$status

elab_lib:
	@mkdir -p $(LIB_BUILD); status=0; for set in $(LIB_PARAMS); do \
	  top=$${set%% *}; params=$${set#$$top}; \
	  TMPDIR=/tmp yosys -q -l $(LIB_BUILD)/elab_$$top.log -p "read_slang -f rtl/lib/lib.f \
	    -f rtl/lib/macros/macros.f --top $$top $$params; hierarchy -top $$top; proc; \
	    check -assert; select -assert-none t:\$$dlatch t:\$$sr" || status=1; \
	done; exit $$status
