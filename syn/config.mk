export PLATFORM    = asap7
export DESIGN_NAME = $(or $(CLW_UNIT),clw_ifu)

CLW_HOME := $(abspath $(dir $(DESIGN_CONFIG))..)

# SOURCES
# The fakeram and fakeregfile models in the file list are for simulation
# only. Synthesis takes those macros as black boxes from their Liberty views.
CLW_FILES := $(shell cat $(CLW_HOME)/rtl/clw_ifu.f)
CLW_MACROS := $(basename $(filter fake%,$(CLW_FILES)))

export VERILOG_FILES = $(addprefix $(CLW_HOME)/rtl/,$(filter-out fake%,$(CLW_FILES)))
export SDC_FILE      = $(CLW_HOME)/syn/$(if $(CLW_UNIT),unit.sdc,constraints.sdc)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# ABC maps each module on its own. Mapping the flattened design in one ABC
# run did not finish in more than two hours, while the kept hierarchy maps
# module by module and still times every path across unit boundaries.
export SYNTH_HIERARCHICAL = 1

# MACROS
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
# Nothing from here on reaches synthesis, so make sta leaves it out of the
# hash that names its unit netlists.
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2

# LAYOUT
# Hold is repaired after clock tree synthesis and again after global route,
# against both corners.
export SKIP_CTS_REPAIR_TIMING  = 0
export SKIP_INCREMENTAL_REPAIR = 0

# A unit alone has far more ports than a block of its area would, and the
# smallest units run out of pin slots at the default spacing of two tracks.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# PORT CLOCK
# Expected clock insertion delay of each unit in ps, from the clock tree
# report of its layout run (Build and test flow, Layout figures). make pnr
# exports it to the unit constraints as CLW_PORT_LATENCY.
export CLW_PORT_LATENCY
# The figure is the midpoint of the smallest and largest network latency
# that report_clock_latency gave after a clock tree built without hold
# repair, because the macro and register trees of a unit are not balanced.
CLW_LATENCY_clw_btb = 670
CLW_LATENCY_clw_ittage = 285
CLW_LATENCY_clw_icache_fill = 171
CLW_LATENCY_clw_itlb = 243
CLW_LATENCY_clw_ghist = 219
CLW_LATENCY_clw_predecode = 243
