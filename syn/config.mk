export PLATFORM    = asap7
export DESIGN_NAME = clw_ifu

CLW_HOME := $(abspath $(dir $(DESIGN_CONFIG))..)

# SOURCES
# The fakeram and fakeregfile models are for simulation only. Synthesis takes
# the macros as black boxes from their Liberty views.
export VERILOG_FILES = $(addprefix $(CLW_HOME)/rtl/,$(filter-out fake%,$(shell cat $(CLW_HOME)/rtl/clw_ifu.f)))
export SDC_FILE      = $(CLW_HOME)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# MACROS
CLW_MACROS = fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x256 fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(CLW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CLW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder map places half-adder cells of the xp5 drive, which the
# platform marks don't-use, so adders are left to ABC.
export ADDER_MAP_FILE :=

# FLOORPLAN
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
