# ORFS design config for Milkweed-DPI, one unit or the whole design from one file
# The caller sets MW_ROOT (repository root) and MW_UNIT (module name).

export PLATFORM    = asap7
export DESIGN_NAME = $(MW_UNIT)
export DESIGN_NICKNAME = milkweed_$(MW_UNIT)

MW_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export VERILOG_FILES = $(shell $(MW_ROOT)/syn/flist.sh $(MW_ROOT) rtl/mw_top.f)
export VERILOG_INCLUDE_DIRS = $(MW_ROOT)/rtl/include
export VERILOG_DEFINES = -D MW_RAM_MACROS
export SDC_FILE = $(MW_ROOT)/syn/constraint.sdc

# Full-size parameters, as mw_top sets them
export VERILOG_TOP_PARAMS = $(MW_PARAMS)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(foreach m,$(MW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement, used by make pnr only
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20
export TNS_END_PERCENT = 100
