VITERBI_FORMAL_DIR := build/viterbi/formal
VITERBI_FORMAL_TASKS := spread exact spread4 spread4q
FORMAL_JOBS ?= 4
SBY ?= sby

.PHONY: formal-viterbi

# the tasks are independent single-threaded runs, so they run side by side
formal-viterbi:
	@mkdir -p $(VITERBI_FORMAL_DIR)
	@echo "formal-viterbi: pg_vit_acs spread by k-induction at depth 3 (two states, and four states with two or four branches), exact selection by BMC at depth 5"
	@printf '%s\n' $(VITERBI_FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
		'rm -rf $(VITERBI_FORMAL_DIR)/{}; TMPDIR=/tmp $(SBY) -f -d $(VITERBI_FORMAL_DIR)/{} dv/formal/viterbi/pg_vit_acs.sby {} \
		> $(VITERBI_FORMAL_DIR)/{}.log 2>&1; true'
	@failed=0; \
	for task in $(VITERBI_FORMAL_TASKS); do \
		if grep -q "^PASS" $(VITERBI_FORMAL_DIR)/$$task/status 2>/dev/null; then \
			echo "formal-viterbi: task $$task passed"; \
		else \
			echo "formal-viterbi: task $$task not passed"; tail -5 $(VITERBI_FORMAL_DIR)/$$task.log; \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	test $$failed -eq 0
