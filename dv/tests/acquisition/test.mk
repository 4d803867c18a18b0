ACQUISITION_PARTS := 1 2 3 4
ACQUISITION_RUNS := $(foreach build,coherent noncoherent,$(foreach part,$(ACQUISITION_PARTS),\
	$(build):target_acquisition_$(part)))
ACQUISITION_LOGS := $(call top_tb_logs,$(ACQUISITION_RUNS))
ACQUISITION_REQUIRED := 38
KNOWN_ISSUES ?= dv/known_issues.txt

TARGET_TESTS += target-acquisition
TOP_TB_TARGET_RUNS += $(ACQUISITION_RUNS)
TOP_TB_FIRST += $(addprefix target_acquisition_,$(ACQUISITION_PARTS))
TOP_TB_PLAIN_TESTS += target_acquisition_%

.PHONY: target-acquisition

# A simulation that crashes still leaves a log, and its runs then count as misses. A build listed in
# the known issues may miss the count, but never the scoreboard.
target-acquisition: $(ACQUISITION_LOGS)
	@passed=0; failed=0; verdict=0; \
	for build in coherent noncoherent; do \
		locked=0; \
		for part in $(ACQUISITION_PARTS); do \
			log=$(TOP_TB_LOGS)/$$build.target_acquisition_$$part.log; \
			grep -E "^  (error|simulation|cycle budget|watchdog)" $$log | head -5 | sed "s/^/$$build part $$part:/" || true; \
			if ! grep -q "^PASS $$build.target_acquisition_$$part$$" $$log; then \
				echo "FAIL $$build part $$part: the simulation did not pass its scoreboard, its runs count as misses"; \
				verdict=1; \
			fi; \
		done; \
		for seed in $$(seq 4001 4040); do \
			part=$$(( (seed - 4001) / 10 + 1 )); log=$(TOP_TB_LOGS)/$$build.target_acquisition_$$part.log; \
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
