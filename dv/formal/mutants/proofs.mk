PYTHON ?= python3
BUILD ?= build
PROOFS_BUILD ?= $(BUILD)/mutant-proofs
MUTANT_PROOFS := m08 m21 m42 m34 m74 m84

.PHONY: mutant-proofs

# sby exits non-zero when a task ends other than expected, a time-out included
mutant-proofs:
	@set -e; for id in $(MUTANT_PROOFS); do \
	  echo "mutant proof $$id"; \
	  $(PYTHON) dv/formal/mutants/prepare.py dv/formal/mutants/$$id.sby --build $(PROOFS_BUILD)/$$id; \
	  (cd $(PROOFS_BUILD)/$$id && TMPDIR=/tmp sby -f $$id.sby > sby.log 2>&1) \
	    || { grep -E 'DONE|failed assertion' $(PROOFS_BUILD)/$$id/sby.log; exit 1; }; \
	  grep -E 'DONE' $(PROOFS_BUILD)/$$id/sby.log; \
	done
