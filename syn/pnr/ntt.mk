# layout of the four-step NTT block at its layout build (LOG_N_MAX 13, NUM_LANES 4)

# The transform engine and the setup unit are too large to prove flat, so
# their parts stay modules in the synthesis and the layout and are proved one
# by one.
PNR_NTT_KEEP_frs_ntt_core := frs_ntt_load frs_ntt_xform frs_ntt_lane frs_mont_mul frs_ntt_buf \
  frs_ntt_twiddle frs_ntt_unload
PNR_NTT_KEEP_frs_ntt_setup := frs_ntt_setup_check frs_ntt_setup_table frs_mont_mul
PNR_NTT_KEEP := $(sort $(PNR_NTT_KEEP_frs_ntt_core) $(PNR_NTT_KEEP_frs_ntt_setup))

# units that the routed top must instance once each
PNR_NTT_UNITS = $(SYNTH_NTT_UNITS)

# Same halo and hierarchy as the Forsterite-CRT top, so that the units and
# parts reach 6_final.v with the ports of the RTL.
PNR_SETTINGS_frs_ntt_top := MACRO_PLACE_HALO="6 6" OPENROAD_HIERARCHICAL=1 \
  PRE_FLOORPLAN_TCL=$(abspath syn/pnr/keep_dead_logic.tcl)

.PHONY: pnr-ntt pnr-ntt-layout pnr-ntt-report

# The reset net is ideal in synthesis only, because layout builds its tree.
$(PNR_DIR)/inputs/frs_ntt_top.sdc: $(PNR_TOP_SDC)
	@mkdir -p $(dir $@)
	grep -v '^[[:space:]]*set_ideal_network' $(PNR_TOP_SDC) > $@.tmp
	grep -q create_clock $@.tmp
	mv $@.tmp $@

# the netlist of make synth-ntt-pnr, which the NTT sign-off proves as well
$(PNR_DIR)/inputs/frs_ntt_top.v: $(PNR_TOP_SDC) syn/pnr/ntt.mk $(wildcard rtl/*.v rtl/*.vh)
	$(MAKE) synth-ntt-pnr
	@mkdir -p $(dir $@)
	cp $(SYNTH_BUILD)/ntt-pnr/frs_ntt_top.v $@.tmp
	mv $@.tmp $@

pnr-ntt: pnr-ntt-layout
	$(MAKE) pnr-ntt-report

pnr-ntt-layout: $(PNR_DIR)/inputs/frs_ntt_top.v $(PNR_DIR)/inputs/frs_ntt_top.sdc
	@echo "layout frs_ntt_top"
	@rm -rf $(PNR_DIR)/frs_ntt_top
	@mkdir -p $(PNR_DIR)/frs_ntt_top
	@$(PNR_FLOW_CHECK)
	@test -x "$(PNR_OPENROAD_EXE)" || { echo "the router is not installed"; exit 1; }
	@start=$$(date +%s); \
	mkdir -p $(PNR_DIR)/frs_ntt_top/tmp; TMPDIR=$(PNR_DIR)/frs_ntt_top/tmp $(MAKE) -C $(FLOW_HOME) \
	  $(call PNR_FLOW_VARS,frs_ntt_top) $(PNR_TOP_FLOW_VARS) > $(PNR_DIR)/frs_ntt_top/flow.log 2>&1; \
	echo "status $$? seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/frs_ntt_top/flow.status
	@cat $(PNR_DIR)/frs_ntt_top/flow.status

pnr-ntt-report:
	$(PYTHON) syn/pnr/ntt_report.py --units $(PNR_NTT_UNITS) -- $(PNR_DIR) --top frs_ntt_top \
	  --parts $(PNR_NTT_KEEP)
