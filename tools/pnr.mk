# router, run inside OpenROAD-flow-scripts in place of openroad
PNR_ROUTER := laypnr

# hold repair on extracted wires and the router's own check for opens, after detailed routing
PNR_HOOKS := POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_route.tcl

# flow variables that put the router in place
pnr_flow_tools = OPENROAD_EXE=$(shell command -v $(PNR_ROUTER)) $(PNR_HOOKS)
