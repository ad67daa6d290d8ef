# layout of the whole top of the layout build (LOG_N_MAX 12, L_MAX 6, NUM_BF 8)

PNR_DIR := $(abspath $(BUILD))/pnr
PNR_TOP_SDC ?= syn/frs.sdc
# the flow folder is needed by the layout and sign-off targets only, so that
# make ci reads this file without it
FLOW_HOME ?=
PNR_FLOW_CHECK = test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; }

include syn/pnr/units.mk
include tools/layout.mk

PNR_FLOW_VARS = \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
  DESIGN_NAME=$(1) \
  WORK_HOME=$(PNR_DIR)/$(1) \
  PNR_NETLIST=$(PNR_DIR)/inputs/$(1).v \
  PNR_SDC=$(PNR_DIR)/inputs/$(1).sdc \
  POST_FINAL_REPORT_TCL=$(abspath syn/pnr/unit_report.tcl) \
  OPENROAD_EXE=$(PNR_OPENROAD_EXE) \
  $(PNR_SETTINGS_$(1))

.PHONY: pnr pnr-top pnr-top-layout pnr-top-report

# The report and the sign-off run even when the layout misses, so every
# result is printed.
pnr: pnr-top-layout
	@status=0; \
	$(MAKE) pnr-top-report || status=1; \
	$(MAKE) signoff || status=1; \
	exit $$status

$(PNR_TOP_SDC):
	@echo "the top-level constraints $@ are missing"; exit 1

# The reset net is ideal in synthesis only, because layout builds its tree.
$(PNR_DIR)/inputs/frs_top.sdc: $(PNR_TOP_SDC)
	@mkdir -p $(dir $@)
	grep -v '^[[:space:]]*set_ideal_network' $(PNR_TOP_SDC) > $@.tmp
	grep -q create_clock $@.tmp
	mv $@.tmp $@

# the netlist of make synth-pnr, which keeps the units and the modules of
# PNR_KEEP with the ports of the text, so that the sign-off proves the
# netlist that was laid out
$(PNR_DIR)/inputs/frs_top.v: $(PNR_TOP_SDC) $(wildcard rtl/*.v rtl/*.vh)
	$(MAKE) synth-pnr
	@mkdir -p $(dir $@)
	cp $(BUILD)/synth/pnr/frs_top.v $@.tmp
	mv $@.tmp $@

pnr-top: pnr-top-layout
	$(MAKE) pnr-top-report

pnr-top-layout: $(PNR_DIR)/inputs/frs_top.v $(PNR_DIR)/inputs/frs_top.sdc
	@echo "layout frs_top"
	@rm -rf $(PNR_DIR)/frs_top
	@mkdir -p $(PNR_DIR)/frs_top
	@$(PNR_FLOW_CHECK)
	@test -x "$(PNR_OPENROAD_EXE)" || { echo "the router is not installed"; exit 1; }
	@start=$$(date +%s); \
	mkdir -p $(PNR_DIR)/frs_top/tmp; TMPDIR=$(PNR_DIR)/frs_top/tmp $(MAKE) -C $(FLOW_HOME) \
	  $(call PNR_FLOW_VARS,frs_top) $(PNR_TOP_FLOW_VARS) > $(PNR_DIR)/frs_top/flow.log 2>&1; \
	echo "status $$? seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/frs_top/flow.status
	@cat $(PNR_DIR)/frs_top/flow.status

pnr-top-report:
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) --top frs_top --parts $(PNR_KEEP)
