VITERBI_FORMAL_DIR := build/viterbi/formal
VITERBI_FORMAL_SBY := dv/formal/viterbi/pg_vit_acs.sby
FORMAL_JOBS ?= $(JOBS)
SBY ?= sby

.PHONY: formal-viterbi

# the tasks are independent single-threaded runs, so they run side by side
formal-viterbi:
	@mkdir -p $(VITERBI_FORMAL_DIR)
	@echo "formal-viterbi: pg_vit_acs spread lemmas by k-induction at depth 3 on two-, four- and eight-state trellises, covers of the bound, exact selection by BMC at depth 5"
	@tasks="$$($(SBY) --dumptasks $(VITERBI_FORMAL_SBY))"; \
	if [ -z "$$tasks" ]; then echo "formal-viterbi: no tasks in $(VITERBI_FORMAL_SBY)"; exit 1; fi; \
	printf '%s\n' $$tasks | xargs -P $(FORMAL_JOBS) -I{} sh -c \
		'rm -rf $(VITERBI_FORMAL_DIR)/{}; TMPDIR=/tmp $(SBY) -f -d $(VITERBI_FORMAL_DIR)/{} $(VITERBI_FORMAL_SBY) {} \
		> $(VITERBI_FORMAL_DIR)/{}.log 2>&1; true'; \
	failed=0; \
	for task in $$tasks; do \
		seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $(VITERBI_FORMAL_DIR)/$$task.log | tail -1); \
		if grep -q "^PASS" $(VITERBI_FORMAL_DIR)/$$task/status 2>/dev/null; then \
			echo "formal-viterbi: task $$task passed in $${seconds:-?} s"; \
		else \
			echo "formal-viterbi: task $$task not passed"; tail -5 $(VITERBI_FORMAL_DIR)/$$task.log; \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "formal-viterbi: $$(echo $$tasks | wc -w) tasks, $$failed not passed"; \
	test $$failed -eq 0
