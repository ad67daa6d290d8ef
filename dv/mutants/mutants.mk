PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
MUTANTS_BUILD ?= $(BUILD)/mutants
MUTANTS_JOBS ?= $(JOBS)
# wall-clock seconds a row, with room for the simulations that make ci runs beside it
MUTANTS_TIMEOUT ?= 300

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANTS_JOBS) --build $(MUTANTS_BUILD) --timeout $(MUTANTS_TIMEOUT)

# the planted Garner distance fault (dv/garner_fault/run.py), on a copy of the tree
GARNER_FAULT_BUILD ?= $(BUILD)/garner_fault

.PHONY: garner-fault

garner-fault:
	$(PYTHON) dv/garner_fault/run.py --build $(GARNER_FAULT_BUILD)
