include tools/synth.mk

SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
SYNTH_TOP ?= frs_top
SYNTH_PARAMS ?=

SYNTH_SOURCES := list=rtl/frs.f list=rtl/frs_macros.f define=FRS_MACROS
SYNTH_COMMON := $(SYNTH_SOURCES) sdc=syn/frs.sdc reset=rst_n threads=$(SYNTH_THREADS)

# $(1): build name, $(2): top, $(3): parameter words, $(4): further words
define SYNTH_BUILD_RULE
	rm -rf $(SYNTH_BUILD)/$(1)
	mkdir -p $(SYNTH_BUILD)/$(1)
	@echo "synthesis $(1): $(2) $(3)"
	@start=$$(date +%s); \
	$(call SYNTH_RUN,$(2),$(SYNTH_BUILD)/$(1),$(SYNTH_COMMON) $(foreach p,$(3),$(call SYNTH_PARAM,$(p))) $(4)) \
	  > $(SYNTH_BUILD)/$(1)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_BUILD)/$(1)/synth.log; echo "synthesis $(1) failed"; exit 1; }; \
	echo "wall $$(( $$(date +%s) - start )) s" > $(SYNTH_BUILD)/$(1)/wall.txt
	@$(call SYNTH_NOTE,$(SYNTH_BUILD)/$(1)/synth.log,$(SYNTH_BUILD)/$(1)/layout_estimate.txt)
	@$(PYTHON) syn/report.py $(SYNTH_BUILD)/$(1) --top $(2) > $(SYNTH_BUILD)/$(1)/summary.txt; \
	  status=$$?; cat $(SYNTH_BUILD)/$(1)/summary.txt $(SYNTH_BUILD)/$(1)/wall.txt; exit $$status
endef

.PHONY: synth synth-full synth-pnr synth-unit

synth: synth-full synth-pnr

synth-full:
	$(call SYNTH_BUILD_RULE,full,frs_top,$(PARAMS_default),$(SYNTH_KEEP_UNITS))

synth-pnr:
	$(call SYNTH_BUILD_RULE,pnr,frs_top,$(PARAMS_pnr),$(SYNTH_KEEP_UNITS) $(SYNTH_KEEP_PARTS) \
	  $(call SYNTH_STAGES,$(SYNTH_BUILD)/pnr/stages))

synth-unit:
	$(call SYNTH_BUILD_RULE,unit/$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH_PARAMS),)

# four-step NTT block, from its own file list, with its units kept
SYNTH_NTT_UNITS := frs_ntt_regs frs_ntt_queue frs_ntt_seq frs_ntt_setup frs_ntt_dma_rd \
  frs_ntt_dma_wr frs_ntt_core
SYNTH_NTT_COMMON = list=$(NTT_RTL_F) list=rtl/frs_macros.f define=FRS_MACROS sdc=syn/frs.sdc \
  reset=rst_n threads=$(SYNTH_THREADS)

.PHONY: synth-ntt synth-ntt-full synth-ntt-pnr

synth-ntt: synth-ntt-full synth-ntt-pnr

synth-ntt-full synth-ntt-pnr: SYNTH_COMMON = $(SYNTH_NTT_COMMON)

synth-ntt-full:
	$(call SYNTH_BUILD_RULE,ntt-full,$(NTT_TOP),$(NTT_PARAMS_default),$(addprefix keep=,$(SYNTH_NTT_UNITS)))

# the layout build also keeps the parts of PNR_NTT_KEEP (syn/pnr/ntt.mk)
synth-ntt-pnr:
	$(call SYNTH_BUILD_RULE,ntt-pnr,$(NTT_TOP),$(NTT_PARAMS_layout),$(addprefix keep=,$(SYNTH_NTT_UNITS) $(PNR_NTT_KEEP)))

# key-switching engine, from its own file list, with its units kept
SYNTH_KS_UNITS := frs_ks_regs frs_ks_queue frs_ks_seq frs_ks_setup frs_ks_dma_rd frs_ks_dma_wr \
  frs_ks_xform frs_ks_mac frs_ks_bconv
SYNTH_KS_COMMON = list=$(KS_RTL_F) list=rtl/frs_macros.f define=FRS_MACROS sdc=syn/frs.sdc \
  reset=rst_n threads=$(SYNTH_THREADS)

.PHONY: synth-ks synth-ks-full synth-ks-layout

synth-ks: synth-ks-full synth-ks-layout

synth-ks-full synth-ks-layout: SYNTH_COMMON = $(SYNTH_KS_COMMON)

# the units are built in place: built apart, each sized its adders to an
# estimate of its own, and the whole design missed the clock by up to 83 ps
synth-ks-full:
	$(call SYNTH_BUILD_RULE,ks-full,$(KS_TOP),$(KS_PARAMS_default),$(addprefix keep=,$(SYNTH_KS_UNITS)) \
	  $(SYNTH_KEEP_IN_PLACE))

synth-ks-layout:
	$(call SYNTH_BUILD_RULE,ks-layout,$(KS_TOP),$(KS_PARAMS_layout),$(addprefix keep=,$(SYNTH_KS_UNITS)) \
	  $(SYNTH_KEEP_IN_PLACE))
