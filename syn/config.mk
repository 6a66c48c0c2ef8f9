# Layout of one unit on ASAP7 with the stock flow
#
# DESIGN_NAME names the unit. Its netlist comes from synthesis of the same
# sources and constraints, so the flow's own synthesis step only copies it.

export PLATFORM = asap7
export DESIGN_NAME ?= ngp_adder_tree
export DESIGN_NICKNAME = $(DESIGN_NAME)

project_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export VERILOG_FILES = $(addprefix $(project_dir)/,$(shell sed -e 's://.*::' $(project_dir)/rtl/ngp_top.f))
export SDC_FILE = $(project_dir)/syn/ngp_top.sdc

# Memory macros
macro_names = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(macro_names:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(macro_names:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY = fake.*
# Every register-file macro has its pins on M4 along one edge. The macros are
# placed in columns along the core's left and right edges with that edge
# turned to the core, and the halo's width is kept free in front of the pins.
export MACRO_PLACEMENT_TCL = $(project_dir)/syn/macro_place.tcl
export MACRO_PLACE_HALO = 10 10

# Units whose pin edges are guarded (syn/macro_place.tcl)
pin_guard_ngp_aligner = 1
pin_guard_ngp_ingest = 1
pin_guard_ngp_link_tx = 1
pin_guard_ngp_model_engine = 1
# With the 4-bit input the tail's two right-facing columns of register files
# kept 30 M4 violations at their pin edges, as the guarded units did before.
pin_guard_ngp_tail = 1
export MACRO_PIN_GUARD = $(or $(pin_guard_$(DESIGN_NAME)),0)
back_gap_ngp_aligner = 0.1
back_gap_ngp_model_engine = 0.1
export MACRO_BACK_GAP = $(back_gap_$(DESIGN_NAME))

# Vias onto the macros' M4 pins stay inside the pins. Their enclosure
# otherwise reached past the pin towards the macro's M4 obstruction, and
# every accessed pin broke the spacing to it.
export VIA_IN_PIN_MIN_LAYER = M4
export VIA_IN_PIN_MAX_LAYER = M4

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
#
# Pins take every track on the edge. The control unit (10,237 port bits) and
# a beam lane (10,904) still need a core larger than their cells, so they are
# placed at a lower utilization. With the 4-bit input the control unit's pins
# outnumber the 9,736 pin positions of a die at 30 %, so it is placed at
# 25 %. The aligner (52 macros, 95 % of its area), the ingest (64 macros) and
# the model engine (32 macros) are placed lower too, because at 50 % the
# channels between their macros did not route. The ingest has 128 macros with
# the 4-bit input, and at 30 % they still fit in 12 columns with channels of
# 48 um, which route clean.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
utilization_ngp_ctrl = 25
utilization_ngp_beam_lane = 22
utilization_ngp_aligner = 30
utilization_ngp_ingest = 30
utilization_ngp_model_engine = 35
export CORE_UTILIZATION = $(or $(utilization_$(DESIGN_NAME)),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.65

# The hold repair of the aligner, the ingest and the model engine ended
# within a few picoseconds of zero, and fell below it after detailed routing
# (the ingest at BC, the engine at WC). A margin keeps it positive. The
# aligner's clock tree skews by about 400 ps.
hold_margin_ngp_aligner = 10
hold_margin_ngp_ingest = 10
hold_margin_ngp_model_engine = 10
export HOLD_SLACK_MARGIN = $(or $(hold_margin_$(DESIGN_NAME)),0)

# Hold repair after the clock tree stops at 20 % of the cells in buffers.
# The aligner's input ports have 139 ps of hold budget against clock
# latencies of 300 to 730 ps and need more buffers than that, so the repair
# stopped short, and the repair after global routing ran out in turn. The
# aligner skips the flow's repair at the clock tree and makes the same one in
# syn/cts_repair.tcl with a limit of 60 %.
hold_buffer_percent_ngp_aligner = 60
export HOLD_BUFFER_PERCENT = $(hold_buffer_percent_$(DESIGN_NAME))
ifneq ($(HOLD_BUFFER_PERCENT),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(project_dir)/syn/cts_repair.tcl
endif

# The aligner's hold repair after global routing ends at its margin, but on
# an estimate that puts its skewed clock tree and long read-data wires later
# than the routed design has them, and the skew buffer's RAM read registers
# came out 10 ps short at WC. It repairs again after detailed routing, on
# extracted parasitics (ROUTED_REPAIR_TCL, given by the layout step).
routed_repair_ngp_aligner = 1
ifneq ($(routed_repair_$(DESIGN_NAME)),)
export POST_DETAIL_ROUTE_TCL = $(ROUTED_REPAIR_TCL)
endif
