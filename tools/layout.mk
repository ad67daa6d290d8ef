# the router for the layout flow

PNR_OPENROAD_EXE = $(shell command -v laypnr)
PNR_VERSION_CMD := laypnr --version

# The whole top keeps its units with the ports of the netlist, set before the
# first step so that 1_synth.odb holds it.
PNR_TOP_FLOW_VARS = PRE_SYNTH_TCL=$(abspath tools/pnr_share_modules.tcl)
