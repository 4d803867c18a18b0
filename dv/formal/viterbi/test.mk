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

VITERBI_FORMAL16_DIR := build/viterbi/formal16
VITERBI_FORMAL16_SBY := dv/formal/viterbi/pg_vit_acs_spread16.sby
VITERBI_FORMAL16_CPU_LIMIT := 300

.PHONY: formal-viterbi-16

# kept out of formal, because the per-landing run has no CPU time left for it
# every task runs under a 2 GB address-space cap, two at a time, and a task
# whose process time passes the limit counts as failed even when it passed
formal-viterbi-16:
	@mkdir -p $(VITERBI_FORMAL16_DIR)
	@echo "formal-viterbi-16: pg_vit_acs step lemmas at 16 states and full width by k-induction at depth 5, best-state lemmas at depth 1, covers of every bound"
	@tasks="$$($(SBY) --dumptasks $(VITERBI_FORMAL16_SBY))"; \
	if [ -z "$$tasks" ]; then echo "formal-viterbi-16: no tasks in $(VITERBI_FORMAL16_SBY)"; exit 1; fi; \
	printf '%s\n' $$tasks | xargs -P 2 -I{} sh -c \
		'rm -rf $(VITERBI_FORMAL16_DIR)/{}; TMPDIR=/tmp prlimit --as=2000000000 $(SBY) -f -d $(VITERBI_FORMAL16_DIR)/{} \
		$(VITERBI_FORMAL16_SBY) {} > $(VITERBI_FORMAL16_DIR)/{}.log 2>&1; true'; \
	failed=0; \
	for task in $$tasks; do \
		seconds=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $(VITERBI_FORMAL16_DIR)/$$task.log | tail -1); \
		if ! grep -q "^PASS" $(VITERBI_FORMAL16_DIR)/$$task/status 2>/dev/null; then \
			echo "formal-viterbi-16: task $$task not passed"; tail -5 $(VITERBI_FORMAL16_DIR)/$$task.log; \
			failed=$$((failed + 1)); \
		elif [ -z "$$seconds" ] || [ "$$seconds" -gt $(VITERBI_FORMAL16_CPU_LIMIT) ]; then \
			echo "formal-viterbi-16: task $$task passed but took $${seconds:-an unknown number of} s of process time"; \
			failed=$$((failed + 1)); \
		else \
			echo "formal-viterbi-16: task $$task passed in $$seconds s of process time"; \
		fi; \
	done; \
	echo "formal-viterbi-16: $$(echo $$tasks | wc -w) tasks, $$failed not passed"; \
	test $$failed -eq 0
