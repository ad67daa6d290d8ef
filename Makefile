BUILD ?= build
PYTHON ?= python3
# cores this process may run on, as taskset leaves them
CORES := $(shell nproc)
JOBS ?= $(CORES)
MODELS ?= $(BUILD)/models

include tools/tools.mk
include dv/mutants/mutants.mk
include dv/formal/mutants/proofs.mk
include dv/formal/formal.mk
include syn/pnr/pnr.mk
include syn/pnr/ntt.mk
include dv/coverage/coverage.mk

RTL_F := rtl/frs.f

LONG_LISTS := dv/top/long.list dv/ntt/top/long.list dv/ks/top/long.list
TOP := frs_top

CONFIGS := default pnr tiny bf4
PARAMS_default := LOG_N_MAX=16 L_MAX=24 NUM_BF=8
PARAMS_pnr := LOG_N_MAX=12 L_MAX=6 NUM_BF=8
PARAMS_tiny := LOG_N_MAX=10 L_MAX=2 NUM_BF=2
PARAMS_bf4 := LOG_N_MAX=16 L_MAX=24 NUM_BF=4

.PHONY: all ci ci-checks ci-tests lint lint-verilator lint-slang test test-unit test-model \
  test-extra test-long test-ks-extended test-sims test-times elab clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for cfg in $(CONFIGS); do \
	  case $$cfg in default) p="$(PARAMS_default)";; pnr) p="$(PARAMS_pnr)";; \
	    tiny) p="$(PARAMS_tiny)";; bf4) p="$(PARAMS_bf4)";; esac; \
	  echo "lint (Verilator) $$cfg: $$p"; \
	  verilator --lint-only -Wall -Irtl -f $(RTL_F) --top-module $(TOP) \
	    $$(for x in $$p; do printf -- '-G%s ' $$x; done); \
	done

lint-slang:
	@set -e; for cfg in $(CONFIGS); do \
	  case $$cfg in default) p="$(PARAMS_default)";; pnr) p="$(PARAMS_pnr)";; \
	    tiny) p="$(PARAMS_tiny)";; bf4) p="$(PARAMS_bf4)";; esac; \
	  echo "lint (slang) $$cfg: $$p"; \
	  slang --quiet -Irtl -f $(RTL_F) -f rtl/frs_sva.f --top $(TOP) \
	    $$(for x in $$p; do printf -- '-G %s ' $$x; done); \
	done

test: test-model test-unit

test-model:
	$(PYTHON) dv/model/crosscheck.py
	$(PYTHON) dv/ntt/model/crosscheck.py
	$(PYTHON) dv/ks/model/crosscheck.py

test-unit:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --build $(BUILD)/tests --models $(MODELS)

test-extra:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --build $(BUILD)/tests-extra --suite extra

test-long:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --build $(BUILD)/tests-long --models $(MODELS) \
	  $(foreach l,$(LONG_LISTS),--list $(l))

# the larger jobs of the key-switching engine, outside CI
test-ks-extended:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --build $(BUILD)/tests-ks-extended --models $(MODELS) \
	  --list dv/ks/top/extended.list

# The simulations of make test and make test-long run in one pool, so the long
# runs start first. The models of make coverage are built in the same pool, so
# that coverage does not wait for the largest one.
test-sims:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --build $(BUILD)/tests --models $(MODELS) \
	  $(foreach l,$(LONG_LISTS),--add-list $(l)) \
	  $(subst --list,--prebuild-list,$(COVERAGE_LISTS)) --prebuild-suite extra,coverage

# the recorded seconds that order the tests, from the runs of the last make ci
test-times:
	$(PYTHON) dv/update_times.py $(BUILD)/tests/times.tsv $(BUILD)/coverage/times.tsv

elab:
	@set -e; for cfg in $(CONFIGS); do \
	  case $$cfg in default) p="$(PARAMS_default)";; pnr) p="$(PARAMS_pnr)";; \
	    tiny) p="$(PARAMS_tiny)";; bf4) p="$(PARAMS_bf4)";; esac; \
	  echo "elab $$cfg: $$p"; \
	  $(call ELAB_CMD,$(TOP),$(RTL_F),$$(for x in $$p; do printf -- '-G %s ' $$x; done)); \
	done

# four-step NTT block
NTT_RTL_F := rtl/frs_ntt.f
NTT_SVA_F := rtl/frs_ntt_sva.f
NTT_TOP := frs_ntt_top

NTT_CONFIGS := default layout small
NTT_PARAMS_default := LOG_N_MAX=17 NUM_LANES=16
NTT_PARAMS_layout := LOG_N_MAX=13 NUM_LANES=4
NTT_PARAMS_small := LOG_N_MAX=12 NUM_LANES=8

.PHONY: lint-ntt-verilator lint-ntt-slang elab-ntt

lint: lint-ntt-verilator lint-ntt-slang

elab: elab-ntt

lint-ntt-verilator:
	@set -e; $(foreach cfg,$(NTT_CONFIGS), \
	  echo "lint (Verilator) ntt $(cfg): $(NTT_PARAMS_$(cfg))"; \
	  verilator --lint-only -Wall -Irtl -f $(NTT_RTL_F) --top-module $(NTT_TOP) \
	    $(addprefix -G,$(NTT_PARAMS_$(cfg)));)

lint-ntt-slang:
	@set -e; $(foreach cfg,$(NTT_CONFIGS), \
	  echo "lint (slang) ntt $(cfg): $(NTT_PARAMS_$(cfg))"; \
	  slang --quiet -Irtl -f $(NTT_RTL_F) -f $(NTT_SVA_F) --top $(NTT_TOP) \
	    $(foreach p,$(NTT_PARAMS_$(cfg)),-G $(p));)

elab-ntt:
	@set -e; $(foreach cfg,$(NTT_CONFIGS), \
	  echo "elab ntt $(cfg): $(NTT_PARAMS_$(cfg))"; \
	  $(call ELAB_CMD,$(NTT_TOP),$(NTT_RTL_F),$(foreach p,$(NTT_PARAMS_$(cfg)),-G $(p)));)

# key-switching engine
KS_RTL_F := rtl/frs_ks.f
KS_SVA_F := rtl/frs_ks_sva.f
KS_TOP := frs_ks_top

KS_CONFIGS := default layout small
KS_PARAMS_default := LOG_N_MAX=16 L_MAX=24 K_MAX=8 NUM_BF=8
KS_PARAMS_layout := LOG_N_MAX=12 L_MAX=6 K_MAX=2 NUM_BF=4
KS_PARAMS_small := LOG_N_MAX=10 L_MAX=2 K_MAX=1 NUM_BF=2

.PHONY: lint-ks-verilator lint-ks-slang elab-ks

lint: lint-ks-verilator lint-ks-slang

elab: elab-ks

lint-ks-verilator:
	@set -e; $(foreach cfg,$(KS_CONFIGS), \
	  echo "lint (Verilator) ks $(cfg): $(KS_PARAMS_$(cfg))"; \
	  verilator --lint-only -Wall -Irtl -f $(KS_RTL_F) --top-module $(KS_TOP) \
	    $(addprefix -G,$(KS_PARAMS_$(cfg)));)

lint-ks-slang:
	@set -e; $(foreach cfg,$(KS_CONFIGS), \
	  echo "lint (slang) ks $(cfg): $(KS_PARAMS_$(cfg))"; \
	  slang --quiet -Irtl -f $(KS_RTL_F) -f $(KS_SVA_F) --top $(KS_TOP) \
	    $(foreach p,$(KS_PARAMS_$(cfg)),-G $(p));)

elab-ks:
	@set -e; $(foreach cfg,$(KS_CONFIGS), \
	  echo "elab ks $(cfg): $(KS_PARAMS_$(cfg))"; \
	  $(call ELAB_CMD,$(KS_TOP),$(KS_RTL_F),$(foreach p,$(KS_PARAMS_$(cfg)),-G $(p)));)

clean:
	rm -rf $(BUILD)

# Two lanes run side by side: the simulations, and the checks with the mutants.
# The checks lane runs as a second shell process, not as a job of this make,
# because a make jobserver would hold back the proof tools' own jobs. Its
# output is printed when both lanes are done. Each phase records its wall and
# CPU time.
CI_TIMES := $(BUILD)/ci-times.txt
CI_CHECKS_LOG := $(BUILD)/ci-checks.log
CI_CHECKS := lint elab formal mutant-proofs mutants garner-fault
CI_TESTS := test-model test-sims coverage

ci:
	@mkdir -p $(BUILD); rm -f $(CI_TIMES) $(CI_CHECKS_LOG)
	@echo "make ci on $(CORES) cores, $(JOBS) jobs"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory ci-checks > $(CI_CHECKS_LOG) 2>&1 & checks=$$!; \
	$(MAKE) --no-print-directory ci-tests; tests=$$?; \
	wait $$checks; checks=$$?; \
	echo "checks lane output:"; cat $(CI_CHECKS_LOG); \
	echo "phase times, two lanes side by side on $(CORES) cores:"; \
	$(PYTHON) dv/ci_times.py --record $(CI_TIMES) report; \
	echo "make ci: $$(( $$(date +%s) - start )) s"; \
	test $$tests -eq 0 && test $$checks -eq 0

ci-checks ci-tests:
	@set -e; lane=$(if $(filter ci-checks,$@),checks,sims); \
	for phase in $(if $(filter ci-checks,$@),$(CI_CHECKS),$(CI_TESTS)); do \
	  $(PYTHON) dv/ci_times.py --record $(CI_TIMES) run $$lane $$phase -- \
	    $(MAKE) --no-print-directory $$phase; \
	done

include syn/synth.mk
include tools/signoff.mk
