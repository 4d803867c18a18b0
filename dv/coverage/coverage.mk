COVERAGE_DIR := build/coverage
COVERAGE_TESTS ?= $(patsubst coherent:%,%,$(filter coherent:%,$(TOP_TB_RUNS)))
COVERAGE_SEED ?= 1
COVERAGE_JOBS ?= 8
COVERAGE_TARGET ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage coverage-run coverage-merge

coverage: coverage-merge
	$(PYTHON) dv/coverage/report.py --lines $(COVERAGE_DIR)/line.info \
		--branches $(COVERAGE_DIR)/branch.info --data $(COVERAGE_DIR)/merged.dat \
		--exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) \
		| tee $(COVERAGE_DIR)/report.txt

# a run that leaves no verdict or no database stops the target
coverage-run: coverage-top-bin
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@mkdir -p $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@printf '%s\n' $(COVERAGE_TESTS) | xargs -P $(COVERAGE_JOBS) -I{} sh -c \
		'PG_COVERAGE_FILE=$(COVERAGE_DIR)/data/top.{} $(COVERAGE_TOP_DIR)/Vtb_top {} \
		--seed $(COVERAGE_SEED) > $(COVERAGE_DIR)/logs/top.{}.log 2>&1; true'
	@missing=0; \
	for test in $(COVERAGE_TESTS); do \
		log=$(COVERAGE_DIR)/logs/top.$$test.log; \
		verdict=$$(grep -E "^(PASS|FAIL) " $$log | tail -1); \
		echo "$${verdict:-NONE coherent.$$test}"; \
		if [ -z "$$verdict" ] || ! ls $(COVERAGE_DIR)/data/top.$$test.*.dat > /dev/null 2>&1; then \
			echo "coverage: run $$test left no verdict or no coverage data"; missing=$$((missing + 1)); \
		fi; \
	done; \
	test $$missing -eq 0

coverage-merge: coverage-run
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	$(VERILATOR_COVERAGE) --filter-type line --write-info $(COVERAGE_DIR)/line.info \
		$(COVERAGE_DIR)/merged.dat
	$(VERILATOR_COVERAGE) --filter-type branch --write-info $(COVERAGE_DIR)/branch.info \
		$(COVERAGE_DIR)/merged.dat
	@rm -rf $(COVERAGE_DIR)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat
