# layout of every unit of the layout build (LOG_N_MAX 12, L_MAX 6, NUM_BF 8)

PNR_DIR := $(abspath $(BUILD))/pnr
PNR_TOP_SDC ?= syn/frs.sdc
# the flow folder is needed by the layout and sign-off targets only, so that
# make ci reads this file without it
FLOW_HOME ?=
PNR_FLOW_CHECK = test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; }

# small units first
PNR_UNITS ?= frs_regs frs_dma_wr frs_packer frs_dma_rd frs_slots frs_seq \
  frs_queue frs_derive frs_intt frs_recon frs_garner

PNR_PARAMS_frs_regs := LOG_N_MAX=12 L_MAX=6 NUM_BF=8
PNR_PARAMS_frs_queue :=
PNR_PARAMS_frs_slots := LOG_N_MAX=12 L_MAX=6
PNR_PARAMS_frs_derive := LOG_N_MAX=12 L_MAX=6
PNR_PARAMS_frs_seq := LOG_N_MAX=12 L_MAX=6 NUM_BF=8
PNR_PARAMS_frs_dma_rd := LOG_N_MAX=12
PNR_PARAMS_frs_dma_wr :=
PNR_PARAMS_frs_intt := LOG_N_MAX=12 NUM_BF=8
PNR_PARAMS_frs_garner := L_MAX=6
PNR_PARAMS_frs_recon := L_MAX=6
PNR_PARAMS_frs_packer := L_MAX=6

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

.PHONY: pnr pnr-units pnr-report pnr-top pnr-top-layout pnr-top-report $(addprefix pnr-,$(PNR_UNITS))
.SECONDARY: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/inputs/$(unit).sdc $(PNR_DIR)/inputs/$(unit).v)

# The whole top is the layout of the block, and its routed netlist is the one
# proved. The units are still laid out on their own until that proof has
# passed. The reports and checks run even when a layout misses, so every
# result is printed.
pnr: pnr-top-layout $(addprefix pnr-,$(PNR_UNITS))
	@status=0; \
	$(MAKE) pnr-top-report || status=1; \
	$(MAKE) pnr-report || status=1; \
	$(MAKE) signoff || status=1; \
	exit $$status

pnr-units: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) pnr-report

pnr-report:
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) $(PNR_UNITS)

$(PNR_TOP_SDC):
	@echo "the top-level constraints $@ are missing"; exit 1

# clock lines of the top constraints, then the unit's port budgets
$(PNR_DIR)/inputs/%.sdc: $(PNR_TOP_SDC) syn/pnr/unit_ports.sdc
	@mkdir -p $(dir $@)
	grep -E '^[[:space:]]*(create_clock|set_clock_uncertainty|set_clock_transition)' $(PNR_TOP_SDC) > $@.tmp
	grep -q create_clock $@.tmp
	cat syn/pnr/unit_ports.sdc >> $@.tmp
	mv $@.tmp $@

$(PNR_DIR)/inputs/%.v: $(PNR_DIR)/inputs/%.sdc $(wildcard rtl/*.v rtl/*.vh)
	$(call PNR_SYNTH_CMD,$*,$(PNR_PARAMS_$*),$<,$@.tmp) > $(PNR_DIR)/inputs/$*.log 2>&1
	mv $@.tmp $@

# A failed flow leaves its status for the report, so the other units still run.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_DIR)/inputs/%.v $(PNR_DIR)/inputs/%.sdc
	@echo "layout $*"
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/flow.status
	@$(PNR_FLOW_CHECK)
	@test -x "$(PNR_OPENROAD_EXE)" || { echo "the router is not installed"; exit 1; }
	@start=$$(date +%s); \
	mkdir -p $(PNR_DIR)/$*/tmp; TMPDIR=$(PNR_DIR)/$*/tmp $(MAKE) -C $(FLOW_HOME) $(call PNR_FLOW_VARS,$*) > $(PNR_DIR)/$*/flow.log 2>&1; \
	echo "status $$? seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/flow.status
	@cat $(PNR_DIR)/$*/flow.status

# whole top, with the units kept as modules of the netlist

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
