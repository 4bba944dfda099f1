# Line and branch coverage in Verilator, outside CI

COVERAGE_JOBS ?= 4

.PHONY: coverage

coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --seed $(SEED) \
		--jobs $(COVERAGE_JOBS) $(if $(ONLY),--only $(ONLY)) $(if $(MERGE_ONLY),--merge-only)
