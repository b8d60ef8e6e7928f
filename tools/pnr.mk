# router, run inside OpenROAD-flow-scripts in place of openroad
PNR_ROUTER := laypnr

# The virtual clock of the ports follows the clock tree from the first stage on, so that a port is
# timed against a neighbour whose registers sit behind a tree like this unit's own. The setting is
# kept in the design database, and the stock flow does not read PNR_ALIGN_VIRTUAL_CLOCKS.
PNR_HOOKS := POST_SYNTH_TCL=$(CURDIR)/tools/pnr_align.tcl

# hold repair on extracted wires and the router's own check for opens, after detailed routing
PNR_HOOKS += POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_route.tcl

# flow variables that put the router in place
pnr_flow_tools = OPENROAD_EXE=$(shell command -v $(PNR_ROUTER)) $(PNR_HOOKS)
