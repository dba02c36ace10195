# one config for every unit; UNIT selects the block (fi_irx is the whole design)
UNIT ?= fi_ctrl
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(shell python3 $(REPO)/syn/flist.py $(REPO) $(UNIT))
export VERILOG_INCLUDE_DIRS = $(shell python3 $(REPO)/syn/flist.py $(REPO) $(UNIT) --incdirs)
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
