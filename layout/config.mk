LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/../syn/constraints.sdc

# macros
PNR_MACROS := \
  fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = $(or $(MACRO_PLACE_HALO_$(PNR_UNIT)),2 2)
export MACRO_ROWS_HALO_X = $(or $(MACRO_ROWS_HALO_$(PNR_UNIT)),2)
export MACRO_ROWS_HALO_Y = $(or $(MACRO_ROWS_HALO_$(PNR_UNIT)),2)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PLACE_DENSITY_$(PNR_UNIT)),0.60)

# Pins take every track of two layers on each side, because several units have more pins than
# every second track of one layer holds around a die of their cell area.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# dgf_dispatch has 9,605 pins on 1,200 um2 of cells
CORE_UTILIZATION_dgf_dispatch := 20

# Units whose macros stand close together get channels between them and rows kept further off,
# for the router's access to the macros' pins.
MACRO_PLACE_HALO_dgf_fetch := 10 10
MACRO_ROWS_HALO_dgf_fetch := 5
CORE_UTILIZATION_dgf_fetch := 30
MACRO_PLACE_HALO_dgf_lsu := 10 10
MACRO_ROWS_HALO_dgf_lsu := 5

# macros moved after placement so that their pin columns lie between the tracks of M5
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_pins.tcl

# Hold is repaired to 10 ps above zero, to leave room for the difference between placement
# estimates and extracted wires. The repair after the clock tree runs in cts.tcl, once the port
# delays refer to the tree.
export HOLD_SLACK_MARGIN = 10
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts.tcl

# reports
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/report.tcl
