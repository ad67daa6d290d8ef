PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
MUTANTS_BUILD ?= $(BUILD)/mutants
MUTANTS_JOBS ?= $(JOBS)

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANTS_JOBS) --build $(MUTANTS_BUILD)

# the planted Garner distance fault (dv/garner_fault/run.py), on a copy of the tree
GARNER_FAULT_BUILD ?= $(BUILD)/garner_fault

.PHONY: garner-fault

garner-fault:
	$(PYTHON) dv/garner_fault/run.py --build $(GARNER_FAULT_BUILD)
