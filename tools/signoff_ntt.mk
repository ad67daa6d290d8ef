# equivalence and gate-level checks of the NTT layout build (NTT_PARAMS_layout)

SYNTH_NTT_PNR_NETLIST ?= $(BUILD)/synth/ntt-pnr/frs_ntt_top.v
PNR_NTT_NETLIST ?= $(PNR_DIR)/frs_ntt_top/results/asap7/frs_ntt_top/base/6_final.v

NTT_SIGNOFF_UNITS := frs_ntt_regs frs_ntt_queue frs_ntt_seq frs_ntt_setup frs_ntt_dma_rd \
  frs_ntt_dma_wr frs_ntt_core
UNIT_PARAMS_frs_ntt_regs := LOG_N_MAX NUM_LANES
UNIT_PARAMS_frs_ntt_seq := LOG_N_MAX NUM_LANES
UNIT_PARAMS_frs_ntt_setup := LOG_N_MAX
UNIT_PARAMS_frs_ntt_dma_rd := LOG_N_MAX NUM_LANES
UNIT_PARAMS_frs_ntt_dma_wr := NUM_LANES
UNIT_PARAMS_frs_ntt_core := LOG_N_MAX NUM_LANES
UNIT_PARAMS_frs_ntt_top := LOG_N_MAX NUM_LANES

# parts of the units kept by PNR_NTT_KEEP (syn/pnr/ntt.mk)
EQUIV_PARTS_frs_ntt_core := frs_ntt_load frs_ntt_xform frs_ntt_lane frs_mont_mul-ntt_lane \
  frs_ntt_buf frs_ntt_twiddle frs_mont_mul-ntt_twiddle frs_ntt_unload frs_mont_mul-ntt_unload
EQUIV_PARTS_frs_ntt_setup := frs_ntt_setup_check frs_ntt_setup_table frs_mont_mul-ntt_check \
  frs_mont_mul-ntt_side frs_mont_mul-ntt_chain
UNIT_PARAMS_frs_ntt_load := LOG_N_MAX NUM_LANES
UNIT_PARAMS_frs_ntt_twiddle := LOG_N_MAX
UNIT_PARAMS_frs_ntt_unload := LOG_N_MAX NUM_LANES
UNIT_PARAMS_frs_ntt_setup_check := LOG_N_MAX
EQUIV_PART_G_frs_ntt_load := LOG_N_MAX=13 NUM_LANES=4 WORD_W=7
EQUIV_PART_G_frs_ntt_xform := NUM_LANES=4 WORD_W=7
EQUIV_PART_G_frs_ntt_buf := WORD_W=7 NUM_LANES=4

# The lane and twiddle multipliers differ only in MQ_SPLIT, so each is looked
# for below its own module.
EQUIV_PART_G_frs_mont_mul-ntt_lane := A_W=36 TAG_W=1
EQUIV_PART_WITHIN_frs_mont_mul-ntt_lane := frs_ntt_lane
EQUIV_PART_G_frs_mont_mul-ntt_twiddle := A_W=36 TAG_W=1 MQ_SPLIT=1
EQUIV_PART_WITHIN_frs_mont_mul-ntt_twiddle := frs_ntt_twiddle
EQUIV_PART_G_frs_mont_mul-ntt_unload := A_W=36 TAG_W=9
EQUIV_PART_WITHIN_frs_mont_mul-ntt_unload := frs_ntt_unload
EQUIV_PART_G_frs_mont_mul-ntt_check := A_W=36 TAG_W=5
EQUIV_PART_WITHIN_frs_mont_mul-ntt_check := frs_ntt_setup_check
EQUIV_PART_G_frs_mont_mul-ntt_side := A_W=36 TAG_W=6
EQUIV_PART_WITHIN_frs_mont_mul-ntt_side := frs_ntt_setup_table
EQUIV_PART_G_frs_mont_mul-ntt_chain := A_W=36 TAG_W=12
EQUIV_PART_WITHIN_frs_mont_mul-ntt_chain := frs_ntt_setup_table

# The parameter check of the routed netlist left 18 points undecided after
# 1,800 s without hints.
EQUIV_STAGE_PARTS += frs_ntt_setup.frs_ntt_setup_check

# wall-clock budgets in seconds, the same for both netlists
EQUIV_NTT_BUDGET ?= 1800
EQUIV_BUDGET_frs_ntt_regs := 600
EQUIV_BUDGET_frs_ntt_queue := 600
EQUIV_BUDGET_frs_ntt_seq := 600
EQUIV_BUDGET_frs_ntt_dma_rd := 1200
EQUIV_BUDGET_frs_ntt_dma_wr := 1200
EQUIV_BUDGET_frs_ntt_core := 1200
EQUIV_BUDGET_frs_ntt_setup := 600
EQUIV_BUDGET_frs_ntt_top := 600
EQUIV_BUDGET_frs_ntt_core.frs_ntt_load := 900
EQUIV_BUDGET_frs_ntt_core.frs_ntt_xform := 600
EQUIV_BUDGET_frs_ntt_core.frs_ntt_lane := 600
EQUIV_BUDGET_frs_ntt_core.frs_ntt_buf := 900
EQUIV_BUDGET_frs_ntt_core.frs_ntt_twiddle := 2400
EQUIV_BUDGET_frs_ntt_core.frs_ntt_unload := 1800
EQUIV_BUDGET_frs_ntt_setup.frs_ntt_setup_check := 1800
EQUIV_BUDGET_frs_ntt_setup.frs_ntt_setup_table := 1800
$(foreach p,lane twiddle unload check side chain,\
  $(eval EQUIV_BUDGET_$(if $(filter lane twiddle unload,$(p)),frs_ntt_core,frs_ntt_setup).frs_mont_mul-ntt_$(p) := 900))

NTT_EQUIV_PARTS := $(foreach u,$(NTT_SIGNOFF_UNITS),$(call unit_parts,$(u)))
NTT_SYNTH_JOBS := $(addprefix ntt-synth/,$(NTT_SIGNOFF_UNITS) $(NTT_EQUIV_PARTS) frs_ntt_top)
NTT_PNR_JOBS := $(addprefix ntt-pnr/,$(NTT_SIGNOFF_UNITS) $(NTT_EQUIV_PARTS) frs_ntt_top)

.PHONY: signoff-ntt equiv-ntt-synth equiv-ntt-pnr gls-ntt reset-x-ntt \
  $(addprefix equiv-,$(NTT_SYNTH_JOBS) $(NTT_PNR_JOBS))

signoff-ntt: equiv-ntt-synth equiv-ntt-pnr gls-ntt reset-x-ntt

ifneq ($(wildcard syn/synth.mk),)
$(BUILD)/synth/ntt-pnr/frs_ntt_top.v:
	$(MAKE) synth-ntt-pnr
endif

$(call equiv_netlist_rules,ntt-synth,$(SYNTH_NTT_PNR_NETLIST),$(SYNTH_NTT_PNR_NETLIST),$(NTT_SIGNOFF_UNITS),frs_ntt_top)
$(call equiv_netlist_rules,ntt-pnr,$(PNR_NTT_NETLIST),,$(NTT_SIGNOFF_UNITS),frs_ntt_top)

$(addprefix equiv-,$(NTT_SYNTH_JOBS) $(NTT_PNR_JOBS)): EQUIV_BUILD_PARAMS = $(NTT_PARAMS_layout)
$(addprefix equiv-,$(NTT_SYNTH_JOBS) $(NTT_PNR_JOBS)): EQUIV_RTL_F = $(NTT_RTL_F)
$(addprefix equiv-,$(NTT_SYNTH_JOBS) $(NTT_PNR_JOBS)): EQUIV_BUDGET = $(EQUIV_NTT_BUDGET)

equiv-ntt-synth: $(SYNTH_NTT_PNR_NETLIST)
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(NTT_SYNTH_JOBS))
	$(call equiv_summary,$(NTT_SYNTH_JOBS),$(SIGNOFF_DIR)/equiv-ntt-synth.txt)

equiv-ntt-pnr:
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-,$(NTT_PNR_JOBS))
	$(call equiv_summary,$(NTT_PNR_JOBS),$(SIGNOFF_DIR)/equiv-ntt-pnr.txt)

# gate-level runs, on the routed netlist unless GLS_NTT_NETLIST names another
GLS_NTT_NETLIST ?= $(PNR_NTT_NETLIST)
GLS_NTT_TEST ?= logn_sweep
GLS_NTT_SEED ?= 26
GLS_NTT_PLUSARGS ?=
GLS_NTT_C := $(GLS_C) dv/ntt/model/frs_ntt_model.c dv/ntt/tb/frs_ntt_mem.c

$(SIGNOFF_DIR)/gls/frs_ntt_top_gates.v: $(GLS_NTT_NETLIST)
	@mkdir -p $(dir $@)
	sed -E 's/^module frs_ntt_top( *)\(/module frs_ntt_top_gates\1(/' $< > $@.tmp
	@test "$$(grep -cE '^module frs_ntt_top_gates *\(' $@.tmp)" = 1 || { echo "no module frs_ntt_top in $<"; exit 1; }
	mv $@.tmp $@

$(SIGNOFF_DIR)/gls/libntt_model.so: $(GLS_NTT_C)
	@mkdir -p $(dir $@)
	gcc -shared -fPIC -O2 -I sw/include -I dv/model $(GLS_NTT_C) -o $@ -lcrypto -lm

gls-ntt: $(SIGNOFF_DIR)/gls/frs_ntt_top_gates.v $(SIGNOFF_DIR)/gls/libntt_model.so
	$(call gls_run,ntt_gls_$(GLS_NTT_TEST),dv/gls/tb_ntt_gates.f,--lib $(SIGNOFF_DIR)/gls/libntt_model.so \
	  --top tb_ntt_top $(addprefix -G ,$(NTT_PARAMS_layout)) --seed $(GLS_NTT_SEED) \
	  +test=$(GLS_NTT_TEST) $(GLS_NTT_PLUSARGS),frs_ntt_top)

reset-x-ntt: $(SIGNOFF_DIR)/gls/frs_ntt_top_gates.v
	$(call gls_run,ntt_reset_x_1,dv/gls/ntt_reset_x_gates.f,--top tb_reset_x --seed 1 +reset_cycles=1,frs_ntt_top)
	$(call gls_run,ntt_reset_x_8,dv/gls/ntt_reset_x_gates.f,--top tb_reset_x --seed 1 +reset_cycles=8,frs_ntt_top)
