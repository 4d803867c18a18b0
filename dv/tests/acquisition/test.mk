ACQUISITION_DIR ?= build/acquisition
ACQUISITION_PARTS := 1 2 3 4
ACQUISITION_LOGS := $(foreach build,coherent noncoherent,$(foreach part,$(ACQUISITION_PARTS),\
	$(ACQUISITION_DIR)/logs/$(build).$(part).log))
ACQUISITION_REQUIRED := 38
KNOWN_ISSUES ?= dv/known_issues.txt

TARGET_TESTS += target-acquisition

.PHONY: target-acquisition acquisition-bins

# the top-level harness of test-top, built once for every target
acquisition-bins: $(TOP_TB_DIR)/coherent/Vtb_top $(TOP_TB_DIR)/noncoherent/Vtb_top

# a simulation that crashes still leaves a log, and its runs then count as misses
$(ACQUISITION_DIR)/logs/%.log: acquisition-bins
	@mkdir -p $(ACQUISITION_DIR)/logs
	@build=$(word 1,$(subst ., ,$*)); part=$(word 2,$(subst ., ,$*)); \
	$(TOP_TB_DIR)/$$build/Vtb_top target_acquisition_$$part --seed 1 > $@ 2>&1 || true

# a build listed in the known issues may miss the count, but never the scoreboard
target-acquisition: acquisition-bins
	@rm -f $(ACQUISITION_LOGS)
	@$(MAKE) --no-print-directory -j $(JOBS) $(ACQUISITION_LOGS)
	@passed=0; failed=0; verdict=0; \
	for build in coherent noncoherent; do \
		locked=0; \
		for part in $(ACQUISITION_PARTS); do \
			log=$(ACQUISITION_DIR)/logs/$$build.$$part.log; \
			grep -E "^  (error|simulation|cycle budget|watchdog)" $$log | head -5 | sed "s/^/$$build part $$part:/" || true; \
			if ! grep -q "^PASS $$build.target_acquisition_$$part$$" $$log; then \
				echo "FAIL $$build part $$part: the simulation did not pass its scoreboard, its runs count as misses"; \
				verdict=1; \
			fi; \
		done; \
		for seed in $$(seq 4001 4040); do \
			part=$$(( (seed - 4001) / 10 + 1 )); log=$(ACQUISITION_DIR)/logs/$$build.$$part.log; \
			line=$$(grep "^run $$build seed $$seed: " $$log || true); \
			if [ -n "$$line" ] && echo "$$line" | grep -q ": PASS " && grep -q "^PASS $$build.target_acquisition_$$part$$" $$log; then \
				locked=$$((locked + 1)); passed=$$((passed + 1)); \
			else \
				failed=$$((failed + 1)); echo "MISS $$build seed $$seed: $${line:-no result in $$log}"; \
			fi; \
		done; \
		if [ $$locked -ge $(ACQUISITION_REQUIRED) ]; then \
			echo "PASS target-acquisition.$$build: $$locked of 40 runs reach lock with right decisions"; \
		elif grep -q "^target-acquisition.$$build " $(KNOWN_ISSUES); then \
			echo "FAIL target-acquisition.$$build: $$locked of 40 runs, $(ACQUISITION_REQUIRED) required (known issue: $$(grep "^target-acquisition.$$build " $(KNOWN_ISSUES) | cut -d' ' -f2-))"; \
		else \
			echo "FAIL target-acquisition.$$build: $$locked of 40 runs, $(ACQUISITION_REQUIRED) required"; verdict=1; \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$verdict -eq 0

