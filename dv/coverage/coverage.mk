COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_LISTS := --list dv/coverage/tests.list --list 'dv/unit/*/tests.list' --list dv/coverage/ntt_tests.list

.PHONY: coverage

# the check runs after failed tests too, so the figures are always printed
coverage:
	@rm -f $(COVERAGE_BUILD)/coverage_tests.txt
	@status=0; \
	$(PYTHON) dv/run_tests.py --coverage -j $(JOBS) --build $(COVERAGE_BUILD) --models $(MODELS) \
	  $(COVERAGE_LISTS) --suite extra,coverage || status=1; \
	$(PYTHON) dv/coverage/check.py --build $(COVERAGE_BUILD) \
	  --report $(COVERAGE_BUILD)/files.txt || status=1; \
	exit $$status
