PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
MUTANTS_BUILD ?= $(BUILD)/mutants
MUTANTS_JOBS ?= $(JOBS)

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANTS_JOBS) --build $(MUTANTS_BUILD)
