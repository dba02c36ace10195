# one config for every layout block, BLOCK names a line of syn/pnr_blocks.txt
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BLOCK_LINE := $(shell awk -v block=$(BLOCK) '$$1 == block' $(REPO)/syn/pnr_blocks.txt)
ifeq ($(words $(BLOCK_LINE)),0)
  $(error BLOCK '$(BLOCK)' is not in syn/pnr_blocks.txt)
endif
BLOCK_UNIT := $(word 2,$(BLOCK_LINE))
BLOCK_TOP := $(word 3,$(BLOCK_LINE))
BLOCK_PARAMS := $(subst =, ,$(filter-out -D% @%,$(wordlist 4,$(words $(BLOCK_LINE)),$(BLOCK_LINE))))
BLOCK_DEFINES := $(filter -D%,$(BLOCK_LINE))
BLOCK_FLOW := $(patsubst @%,%,$(filter @%,$(BLOCK_LINE)))

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK_TOP)
export DESIGN_NICKNAME = $(BLOCK)
export VERILOG_FILES := $(shell python3 $(REPO)/syn/flist.py $(REPO) $(BLOCK_UNIT))
export VERILOG_INCLUDE_DIRS := $(shell python3 $(REPO)/syn/flist.py $(REPO) $(BLOCK_UNIT) --incdirs)
ifneq ($(BLOCK_PARAMS),)
  export VERILOG_TOP_PARAMS = $(BLOCK_PARAMS)
endif
ifneq ($(BLOCK_DEFINES),)
  export VERILOG_DEFINES = $(BLOCK_DEFINES)
endif
export SDC_FILE = $(REPO)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Constant tables are inferred as ROMs and end up as gates. The RAM wrappers
# put every writable array over 4096 bits into macros, and make synth fails
# on any that is left, so the flow's array limit only has to pass the tables.
export SYNTH_MEMORY_MAX_BITS = 65536
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# floorplan settings of one block (@NAME=VALUE in its line)
$(foreach setting,$(BLOCK_FLOW),$(eval export $(setting)))
