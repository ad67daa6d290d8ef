BUILD ?= build
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS ?= 3
FORMAL_PROPS := dv/formal/props

# proof and task, one word each
FORMAL_RUNS := \
  ctrl.prove ctrl.reach \
  queue.depth2 queue.depth4 queue.reach \
  dma_rd.prove dma_rd.reach \
  dma_wr.prove dma_wr.reach \
  banks.n10_bf2 banks.n10_bf4 banks.n10_bf8 \
  banks.n16_bf2 banks.n16_bf4 banks.n16_bf8 banks.reach \
  ntt_queue.prove ntt_queue.reach \
  ntt_ctrl.prove ntt_ctrl.reach \
  ntt_barrier.prove ntt_barrier.reach \
  ntt_region.prove \
  ntt_dma_wr.lanes4 ntt_dma_wr.lanes16 ntt_dma_wr.reach

FORMAL_STAMPS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .done,$(FORMAL_RUNS)))

.PHONY: formal formal-tools formal-all

formal: formal-tools
	@rm -f $(FORMAL_STAMPS)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) formal-all
	@echo "formal: $(words $(FORMAL_RUNS)) proofs passed"

formal-tools:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@command -v yosys > /dev/null || { echo "formal: yosys not found"; exit 1; }

formal-all: $(FORMAL_STAMPS)

# sby exits non-zero when a task ends other than expected, an undecided proof or a time-out
# included
$(FORMAL_BUILD)/%.done:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	  dir=$(abspath $(FORMAL_BUILD))/$*; \
	  start=$$(date +%s); \
	  if (cd $(FORMAL_PROPS) && TMPDIR=/tmp sby -f $$proof.sby -d $$dir $$task > $$dir.log 2>&1); then \
	    echo "formal $$proof $$task: pass, $$(( $$(date +%s) - start )) s"; touch $@; \
	  else \
	    echo "formal $$proof $$task: FAILED, log in $$dir.log"; \
	    grep -E 'summary: +(failed|unreached|engine)|DONE|ERROR' $$dir.log | sed 's/^/  /'; exit 1; \
	  fi
