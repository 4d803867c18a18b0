QUARTER_MODES := 2rc 3rc
QUARTER_TESTS := $(foreach mode,$(QUARTER_MODES),acquire_quarter_$(mode) $(foreach part,2 3 4,acquire_quarter_$(mode)_$(part)))
QUARTER_LOGS := $(call top_tb_logs,$(foreach build,coherent noncoherent,$(addprefix $(build):,$(QUARTER_TESTS))))
QUARTER_REQUIRED := 38
KNOWN_ISSUES ?= dv/known_issues.txt

.PHONY: target-acquisition-quaternary

# The first simulation of each mode and build is the per-landing run of seeds 4001 to 4012, and the
# others take 4013 to 4040 in twelves. A simulation that fails its scoreboard or leaves no result
# makes its runs misses.
target-acquisition-quaternary: $(QUARTER_LOGS)
	@verdict=0; \
	for build in coherent noncoherent; do \
		for mode in $(QUARTER_MODES); do \
			locked=0; jobs=""; \
			for seed in $$(seq 4001 4040); do \
				part=$$(( (seed - 4001) / 12 + 1 )); test=acquire_quarter_$$mode; \
				[ $$part -gt 1 ] && test=$${test}_$$part; \
				log=$(TOP_TB_LOGS)/$$build.$$test.log; \
				line=$$(grep -E "^run $$build $$mode[a-z0-9_]* seed $$seed channel " $$log || true); \
				job=$$(echo "$$line" | sed -nE "s/.* lock job ([0-9]+),.*/\1/p"); \
				[ -n "$$job" ] && jobs="$$jobs $$job"; \
				if [ -n "$$line" ] && echo "$$line" | grep -q ": PASS " && grep -q "^PASS $$build.$$test$$" $$log; then \
					locked=$$((locked + 1)); \
				else \
					echo "MISS $$build $$mode seed $$seed: $${line:-no result in $$log}"; \
					grep -q "^PASS $$build.$$test$$" $$log || echo "  $$build.$$test did not pass its scoreboard"; \
				fi; \
			done; \
			echo "$$jobs" | tr ' ' '\n' | sed '/^$$/d' | sort -n | awk -v name="$$build $$mode" \
				'{ v[NR] = $$1 } END { if (NR == 0) { print name ": no run locked"; exit } \
				m = int((NR * 50 + 99) / 100); p = int((NR * 90 + 99) / 100); \
				printf "%s lock jobs of %d locked runs: min %d, median %d, 90th percentile %d, max %d\n", \
				name, NR, v[1], v[m], v[p], v[NR] }'; \
			key=target-acquisition-quaternary.$$build.$$mode; \
			if [ $$locked -ge $(QUARTER_REQUIRED) ]; then \
				echo "PASS $$key: $$locked of 40 runs reach lock with right decisions"; \
			elif grep -q "^$$key " $(KNOWN_ISSUES); then \
				echo "FAIL $$key: $$locked of 40 runs, $(QUARTER_REQUIRED) required (known issue: $$(grep "^$$key " $(KNOWN_ISSUES) | cut -d' ' -f2-))"; \
			else \
				echo "FAIL $$key: $$locked of 40 runs, $(QUARTER_REQUIRED) required"; verdict=1; \
			fi; \
		done; \
	done; \
	test $$verdict -eq 0
