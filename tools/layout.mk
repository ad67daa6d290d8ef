# commands of the router and of the unit synthesis for the layout

PNR_OPENROAD_EXE = $(shell command -v laypnr)
PNR_VERSION_CMD := laypnr --version

# The whole top keeps its units with the ports of the netlist, set before the
# first step so that 1_synth.odb holds it.
PNR_TOP_FLOW_VARS = PRE_SYNTH_TCL=$(abspath tools/pnr_share_modules.tcl)

PNR_SYNTH_LIBS := \
  lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  lib/NLDM/fakeregfile_128x64.lib \
  lib/NLDM/fakeregfile_64x64.lib \
  lib/NLDM/fakeregfile_32x46.lib

# one unit alone with its build parameters, and the modules of PNR_KEEP_<unit>
# kept with the ports of the text
# $(1): unit, $(2): parameter words, $(3): constraints, $(4): netlist
PNR_SYNTH_CMD = $(SYNTH_BIN) --top $(1) \
  $(foreach lib,$(PNR_SYNTH_LIBS),--lib $(FLOW_HOME)/platforms/asap7/$(lib)) \
  --threads 4 --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --sdc $(3) --same-polarity --apart-behind-keeps -D FRS_MACROS -I rtl -f $(RTL_F) rtl/frs_ram_macro.v \
  $(foreach p,$(2),-G $(p)) \
  $(if $(PNR_KEEP_$(1)),$(addprefix --keep ,$(PNR_KEEP_$(1))) --keep-ports) -o $(4)

# Flow settings for a unit laid out with its modules kept. The router links
# the netlist with its hierarchy, and every copy of a module gets the same
# cells and no new ports, so that 6_final.v holds each module once with the
# ports of the text and each can be proved on its own.
PNR_HIER_SETTINGS = OPENROAD_HIERARCHICAL=1 PRE_SYNTH_TCL=$(abspath tools/pnr_share_modules.tcl)
