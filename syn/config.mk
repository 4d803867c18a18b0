ifndef PG_ROOT
export PG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
endif

export PLATFORM = asap7
export DESIGN_NAME ?= pg_cpm_demod
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources under the top only, so a unit builds while others are being edited
export VERILOG_FILES := $(shell tclsh $(PG_ROOT)/syn/rtl_files.tcl $(PG_ROOT) $(DESIGN_NAME))
ifeq ($(strip $(VERILOG_FILES)),)
$(error no sources found for $(DESIGN_NAME))
endif
export VERILOG_TOP_PARAMS ?= COHERENT 1
export SDC_FILE = $(PG_ROOT)/syn/constraints.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
# Booth multipliers: the default array mapping left the Farrow's Horner
# products within 15 ps of the slow corner in the full-size netlist, and Booth
# recoding gives them about 190 ps more for under 2 % more cells
export SYNTH_ARGS = -noabc -booth
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =
export SYNTH_CANONICALIZE_TCL = $(PG_ROOT)/syn/canonicalize.tcl

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros, blackboxed in synthesis through their liberty cells
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# layout
export CORE_UTILIZATION ?= $(or $(utilization_$(DESIGN_NICKNAME)),40)
export PLACE_DENSITY ?= 0.55

# Hold is repaired after clock tree synthesis on estimated wires and not again
# after routing, so it is repaired with a margin that routed wires cannot use up.
# The blocks below repair again after global routing, with a wider margin.
# Their input ports drive RAM macros directly, and the macros' clock branch is
# mostly delay buffers, while the register tree that the port budgets are
# referenced to comes out about 25 ps faster on global-route wires than on the
# placement estimate. In pg_sample_fifo that left -14.1 ps of hold at BC after
# routing, from a 15 ps margin at clock tree synthesis. A 15 ps margin after
# global routing came down to 7.3 ps once the hold buffers were legalized, so
# these blocks use 30 ps.
global_route_repair_blocks = pg_sample_fifo
global_route_repair = $(filter $(DESIGN_NICKNAME),$(global_route_repair_blocks))
export SKIP_INCREMENTAL_REPAIR = $(if $(global_route_repair),0,1)
export HOLD_SLACK_MARGIN = $(if $(global_route_repair),30,15)

# A unit with wide configuration ports needs more die edge for its pins than
# its cells would give. Pins sit one track apart, and these blocks get a lower
# utilization so that their perimeter holds every pin.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
utilization_pg_scheduler = 16
utilization_pg_admission = 5

# pg_scheduler has its clock pin placed by hand, away from the packed edge pins
export IO_CONSTRAINTS = $(if $(filter pg_scheduler,$(DESIGN_NICKNAME)),$(PG_ROOT)/syn/pins_pg_scheduler.tcl)
