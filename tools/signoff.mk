# equivalence and gate-level checks of the layout build (PARAMS_pnr)

SIGNOFF_DIR := $(BUILD)/signoff
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# slow corner, the macros last
SIGNOFF_LIBS ?= \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_32x46.lib
export SIGNOFF_LIBS

SIGNOFF_CELL_MODELS ?= \
  $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
  $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
  $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  $(ASAP7_CELL_MODEL_DIR)/empty.v

SIGNOFF_THREADS ?= 3

# wall-clock budget of a job in seconds, the same for both netlists
EQUIV_BUDGET ?= 3600
EQUIV_BUDGET_frs_intt := 600
EQUIV_BUDGET_frs_intt.frs_intt_bf := 600
EQUIV_BUDGET_frs_intt.frs_mont_mul-lane := 900
EQUIV_BUDGET_frs_intt.frs_mont_mul-twiddle := 900
EQUIV_BUDGET_frs_intt.frs_twiddle := 2400
EQUIV_BUDGET_frs_intt.frs_poly_buf := 1800
EQUIV_BUDGET_frs_intt.frs_intt_unload := 600
EQUIV_BUDGET_frs_intt.frs_intt_agen := 600
EQUIV_BUDGET_frs_garner.frs_garner_lane := 900
EQUIV_BUDGET_frs_garner.frs_mont_mul-garner := 900
job_budget = $(or $(EQUIV_BUDGET_$(notdir $(1))),$(EQUIV_BUDGET))

# The synthesized layout build comes from the synthesis targets where they
# are present, and from a synthesis of its own otherwise.
ifneq ($(wildcard syn/synth.mk),)
SYNTH_PNR_NETLIST ?= $(BUILD)/synth/pnr/frs_top.v
else
SYNTH_PNR_NETLIST ?= $(SIGNOFF_DIR)/synth/frs_top.v
endif

# routed netlist of the whole top
PNR_DIR ?= $(abspath $(BUILD))/pnr
PNR_TOP_NETLIST ?= $(PNR_DIR)/frs_top/results/asap7/frs_top/base/6_final.v

SIGNOFF_UNITS := frs_regs frs_queue frs_slots frs_derive frs_seq frs_dma_rd frs_dma_wr \
  frs_intt frs_garner frs_recon frs_packer
UNIT_PARAMS_frs_regs := LOG_N_MAX L_MAX NUM_BF
UNIT_PARAMS_frs_slots := LOG_N_MAX L_MAX
UNIT_PARAMS_frs_derive := LOG_N_MAX L_MAX
UNIT_PARAMS_frs_seq := LOG_N_MAX L_MAX NUM_BF
UNIT_PARAMS_frs_dma_rd := LOG_N_MAX
UNIT_PARAMS_frs_intt := LOG_N_MAX NUM_BF
UNIT_PARAMS_frs_garner := L_MAX
UNIT_PARAMS_frs_recon := L_MAX
UNIT_PARAMS_frs_packer := L_MAX
UNIT_PARAMS_frs_top := LOG_N_MAX L_MAX NUM_BF
# build and file list of the jobs; the NTT jobs set their own (signoff_ntt.mk)
EQUIV_BUILD_PARAMS = $(PARAMS_pnr)
EQUIV_RTL_F =
unit_params = $(filter $(addsuffix =%,$(UNIT_PARAMS_$(1))),$(EQUIV_BUILD_PARAMS))
unit_g = $(addprefix -G ,$(call unit_params,$(1))) \
  $(if $(EQUIV_RESET_$(1)),--reset $(EQUIV_RESET_$(1))) \
  $(if $(filter $(1),$(EQUIV_STAGE_UNITS)),--hints $(SIGNOFF_DIR)/stages/$(1))

# Arithmetic units are proved with the stages of a synthesis of the unit
# alone as hints, since the stages of the whole build are too large to be read.
EQUIV_STAGE_UNITS := frs_recon

# Modules that a unit keeps in both its netlists (PNR_KEEP_<unit>) are proved
# one by one, and the unit is then proved with them as black boxes. A part is
# named by its module, with a suffix after "-" where the module is kept with
# several sets of parameters. Its parameters are those of EQUIV_PART_G_<part>,
# or else those of the layout build that UNIT_PARAMS_<module> names.
EQUIV_PARTS_frs_intt := frs_intt_bf frs_mont_mul-lane frs_mont_mul-twiddle frs_twiddle \
  frs_poly_buf frs_intt_unload frs_intt_agen
EQUIV_PART_G_frs_mont_mul-lane := A_W=37 TAG_W=1
EQUIV_PART_G_frs_mont_mul-twiddle := A_W=36 TAG_W=7
UNIT_PARAMS_frs_twiddle := LOG_N_MAX NUM_BF
UNIT_PARAMS_frs_poly_buf := LOG_N_MAX NUM_BF
UNIT_PARAMS_frs_intt_unload := LOG_N_MAX
UNIT_PARAMS_frs_intt_agen := LOG_N_MAX NUM_BF
EQUIV_PARTS_frs_garner := frs_garner_lane frs_mont_mul-garner
# MQ_SPLIT of the Garner lanes (FRS_GARNER_MQ_SPLIT) does not show at the ports
EQUIV_PART_G_frs_mont_mul-garner := A_W=38 TAG_W=1 MQ_SPLIT=1

part_module = $(firstword $(subst -, ,$(1)))
part_modules = $(sort $(foreach p,$(EQUIV_PARTS_$(1)),$(call part_module,$(p))))
# A part is looked for below its unit, or below EQUIV_PART_WITHIN_<part> where
# two variants of its module below the unit have the same ports.
# $(1): unit, $(2): part
part_args = --unit $(call part_module,$(2)) --within $(or $(EQUIV_PART_WITHIN_$(2)),$(1)) \
  $(addprefix -G ,$(call part_g,$(2))) \
  $(addprefix --blackbox ,$(filter-out $(call part_module,$(2)),$(call part_modules,$(1)))) \
  $(if $(call part_stage,$(1),$(2)),--hints $(call part_stage,$(1),$(2)))
unit_boxes = $(addprefix --blackbox ,$(call part_modules,$(1)))

# Parts proved with the stages of a synthesis of the part alone as hints, named
# as unit.part, as EQUIV_STAGE_UNITS does for whole units.
EQUIV_STAGE_PARTS ?=
part_stage = $(if $(filter $(1).$(2),$(EQUIV_STAGE_PARTS)),$(SIGNOFF_DIR)/stages-part/$(1).$(2))
part_g = $(if $(EQUIV_PART_G_$(1)),$(EQUIV_PART_G_$(1)),$(call unit_params,$(call part_module,$(1))))
unit_parts = $(foreach p,$(EQUIV_PARTS_$(1)),$(1).$(p))

GLS_TEST ?= ntt_n10_l3_signed
GLS_SEED ?= 1
GLS_C := dv/model/frs_model.c dv/tb/frs_mem.c dv/tb/frs_regs_dpi.c

.PHONY: signoff equiv-synth equiv-pnr gls reset-x

signoff: equiv-synth equiv-pnr gls reset-x

ifneq ($(wildcard syn/synth.mk),)
$(BUILD)/synth/pnr/frs_top.v:
	$(MAKE) synth-pnr
endif

# own synthesis, the units and their parts kept with the ports of the RTL
$(SIGNOFF_DIR)/synth/frs_top.v:
	@mkdir -p $(SIGNOFF_DIR)/synth
	echo 'create_clock -name clk -period 2600 [get_ports clk]' > $(SIGNOFF_DIR)/synth/clock.sdc
	gatesyn --top frs_top $(addprefix --lib ,$(SIGNOFF_LIBS)) --threads $(SIGNOFF_THREADS) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --sdc $(SIGNOFF_DIR)/synth/clock.sdc \
	  --same-polarity --apart-behind-keeps -D FRS_MACROS -I rtl -f $(RTL_F) rtl/frs_ram_macro.v \
	  $(addprefix -G ,$(PARAMS_pnr)) $(addprefix --keep ,$(SIGNOFF_UNITS) $(PNR_KEEP)) --keep-ports \
	  -o $@.tmp > $(SIGNOFF_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(SIGNOFF_DIR)/synth/synth.log; exit 1; }
	mv $@.tmp $@

$(SIGNOFF_DIR)/stages/%/ladder.txt:
	@rm -rf $(dir $@); mkdir -p $(SIGNOFF_DIR)/stages
	echo 'create_clock -name clk -period 2600 [get_ports clk]' > $(SIGNOFF_DIR)/stages/clock.sdc
	gatesyn --top $* $(addprefix --lib ,$(SIGNOFF_LIBS)) --threads $(SIGNOFF_THREADS) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --sdc $(SIGNOFF_DIR)/stages/clock.sdc \
	  --same-polarity --apart-behind-keeps -D FRS_MACROS -I rtl -f $(RTL_F) rtl/frs_ram_macro.v \
	  $(addprefix -G ,$(call unit_params,$*)) --stages $(dir $@) -o $(SIGNOFF_DIR)/stages/$*.v \
	  > $(SIGNOFF_DIR)/stages/$*.log 2>&1 || { tail -20 $(SIGNOFF_DIR)/stages/$*.log; exit 1; }
	@test -f $@

# the stem is unit.part; the file list, parameters and black boxes are those
# of the job that needs the stages, since eqcheck reads no stage whose boxes
# have no partner
$(SIGNOFF_DIR)/stages-part/%/ladder.txt:
	@rm -rf $(dir $@); mkdir -p $(dir $@)
	echo 'create_clock -name clk -period 2600 [get_ports clk]' > $(dir $@)clock.sdc
	gatesyn --top $(call part_module,$(word 2,$(subst ., ,$*))) $(addprefix --lib ,$(SIGNOFF_LIBS)) \
	  --threads $(SIGNOFF_THREADS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --sdc $(dir $@)clock.sdc \
	  --same-polarity --apart-behind-keeps -D FRS_MACROS -I rtl -f $(or $(EQUIV_RTL_F),$(RTL_F)) rtl/frs_ram_macro.v \
	  $(addprefix -G ,$(call part_g,$(word 2,$(subst ., ,$*)))) \
	  $(addprefix --blackbox ,$(filter-out $(call part_module,$(word 2,$(subst ., ,$*))),$(call part_modules,$(word 1,$(subst ., ,$*))))) \
	  --stages $(dir $@) -o $(dir $@)part.v \
	  > $(dir $@)synth.log 2>&1 || { tail -20 $(dir $@)synth.log; exit 1; }
	@test -f $@

# one proof a unit, each with a result file that the summary reads
# $(1): job name, $(2): netlist, $(3): further arguments
define equiv_job
	@mkdir -p $(dir $(SIGNOFF_DIR)/equiv/$(1))
	@rm -f $(SIGNOFF_DIR)/equiv/$(1).result
	@tools/equiv_unit.sh --netlist $(2) --work $(SIGNOFF_DIR)/equiv/$(1) --budget $(call job_budget,$(1)) \
	  --threads $(SIGNOFF_THREADS)$(if $(EQUIV_RTL_F), --rtl $(EQUIV_RTL_F)) $(3) > $(SIGNOFF_DIR)/equiv/$(1).result 2>&1; rc=$$?; \
	  cat $(SIGNOFF_DIR)/equiv/$(1).result; exit $$rc
endef

# $(1): job names, $(2): summary file
define equiv_summary
	@status=0; : > $(2); \
	for job in $(1); do \
	  f=$(SIGNOFF_DIR)/equiv/$$job.result; \
	  if [ -f $$f ] && grep -q '^RESULT .* PROVED ' $$f; then grep '^RESULT' $$f >> $(2); \
	  else status=1; { grep '^RESULT' $$f 2>/dev/null || echo "RESULT $$job FAIL (no result)"; } >> $(2); fi; \
	done; \
	echo "summary in $(2):"; cat $(2); \
	if [ $$status -ne 0 ]; then echo "equivalence: FAILED"; exit 1; fi; echo "equivalence: all proved"
endef

# Units that the proof of the top keeps open, with their parts as black boxes.
# In the routed netlist the bits of tw_col that frs_dma_rd ties to 0 lost their
# buffers, so frs_garner's inputs for them have no driver there. They are read
# by no gate of frs_garner, but a box input is compared all the same.
EQUIV_TOP_OPEN_frs_top := frs_dma_rd frs_garner

EQUIV_PARTS := $(foreach u,$(SIGNOFF_UNITS),$(call unit_parts,$(u)))
SYNTH_JOBS := $(addprefix synth/,$(SIGNOFF_UNITS) $(EQUIV_PARTS) frs_top)
PNR_JOBS := $(addprefix pnr/,$(SIGNOFF_UNITS) $(EQUIV_PARTS) frs_top)

.PHONY: $(addprefix equiv-,$(SYNTH_JOBS) $(PNR_JOBS))

# Both netlists are proved alike: each part alone, each unit with its parts as
# black boxes, and the top with the units as black boxes.
# $(1): job folder, $(2): netlist, $(3): prerequisite that makes the netlist,
# $(4): units (SIGNOFF_UNITS), $(5): top (frs_top)
define equiv_netlist_rules
$(foreach u,$(or $(4),$(SIGNOFF_UNITS)),$(eval equiv-$(1)/$(u): $(3) \
  $(if $(filter $(u),$(EQUIV_STAGE_UNITS)),$(SIGNOFF_DIR)/stages/$(u)/ladder.txt) ; \
  $$(call equiv_job,$(1)/$(u),$(2),--unit $(u) $$(call unit_g,$(u)) $$(call unit_boxes,$(u)))))
$(foreach u,$(or $(4),$(SIGNOFF_UNITS)),$(foreach p,$(EQUIV_PARTS_$(u)),$(eval equiv-$(1)/$(u).$(p): $(3) \
  $(if $(call part_stage,$(u),$(p)),$(call part_stage,$(u),$(p))/ladder.txt) ; \
  $$(call equiv_job,$(1)/$(u).$(p),$(2),$$(call part_args,$(u),$(p))))))
$(eval equiv-$(1)/$(or $(5),frs_top): $(3) ; \
  $$(call equiv_job,$(1)/$(or $(5),frs_top),$(2),--unit $(or $(5),frs_top) $$(call unit_g,$(or $(5),frs_top)) \
  $$(addprefix --blackbox ,$$(filter-out $$(EQUIV_TOP_OPEN_$(or $(5),frs_top)),$(or $(4),$$(SIGNOFF_UNITS)))) \
  $$(foreach u,$$(EQUIV_TOP_OPEN_$(or $(5),frs_top)),$$(call unit_boxes,$$(u)))))
endef

$(call equiv_netlist_rules,synth,$(SYNTH_PNR_NETLIST),$(SYNTH_PNR_NETLIST))
$(call equiv_netlist_rules,pnr,$(PNR_TOP_NETLIST),)

# every job runs, and the summary fails if any was not proved
equiv-synth: $(SYNTH_PNR_NETLIST)
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(SYNTH_JOBS))
	$(call equiv_summary,$(SYNTH_JOBS),$(SIGNOFF_DIR)/equiv-synth.txt)

equiv-pnr:
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(PNR_JOBS))
	$(call equiv_summary,$(PNR_JOBS),$(SIGNOFF_DIR)/equiv-pnr.txt)

# gate-level simulation of the routed netlist: its top is renamed so that the
# shell in dv/gls takes the testbench's parameters
GLS_NETLIST ?= $(PNR_TOP_NETLIST)

$(SIGNOFF_DIR)/gls/frs_top_gates.v: $(GLS_NETLIST)
	@mkdir -p $(dir $@)
	sed -E 's/^module frs_top( *)\(/module frs_top_gates\1(/' $< > $@.tmp
	@test "$$(grep -cE '^module frs_top_gates *\(' $@.tmp)" = 1 || { echo "no module frs_top in $<"; exit 1; }
	mv $@.tmp $@

$(SIGNOFF_DIR)/gls/libmodel.so: $(GLS_C)
	@mkdir -p $(dir $@)
	gcc -shared -fPIC -O2 -I sw/include -I dv/model $(GLS_C) -o $@ -lcrypto -lm

# $(1): name, $(2): file list, $(3): top and options, $(4): top of the netlist (frs_top)
define gls_run
	@mkdir -p $(SIGNOFF_DIR)/gls
	@start=$$(date +%s); \
	$(SIM_RUN) -f $(2) $(SIGNOFF_DIR)/gls/$(or $(4),frs_top)_gates.v $(SIGNOFF_CELL_MODELS) -nospecify $(3) \
	  > $(SIGNOFF_DIR)/gls/$(1).log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q '^ *TEST PASSED *$$' $(SIGNOFF_DIR)/gls/$(1).log && \
	   ! grep -q 'TEST FAILED' $(SIGNOFF_DIR)/gls/$(1).log; then \
	  echo "$(1): PASS in $$seconds s, log $(SIGNOFF_DIR)/gls/$(1).log"; \
	else \
	  grep -E 'ERROR|Error|error|FAIL' $(SIGNOFF_DIR)/gls/$(1).log | head -20; \
	  echo "$(1): FAIL (exit $$rc) in $$seconds s, log $(SIGNOFF_DIR)/gls/$(1).log"; exit 1; \
	fi
endef

gls: $(SIGNOFF_DIR)/gls/frs_top_gates.v $(SIGNOFF_DIR)/gls/libmodel.so
	$(call gls_run,gls_$(GLS_TEST),dv/gls/tb_gates.f,--lib $(SIGNOFF_DIR)/gls/libmodel.so \
	  --top tb_top $(addprefix -G ,$(PARAMS_pnr)) --seed $(GLS_SEED) +test=$(GLS_TEST))

# four-state from power-up, so no random start here
reset-x: $(SIGNOFF_DIR)/gls/frs_top_gates.v
	$(call gls_run,reset_x_1,dv/gls/reset_x_gates.f,--top tb_reset_x --seed 1 +reset_cycles=1)
	$(call gls_run,reset_x_8,dv/gls/reset_x_gates.f,--top tb_reset_x --seed 1 +reset_cycles=8)

include tools/signoff_ntt.mk
