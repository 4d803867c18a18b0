VITERBI_FORMAL_DIR := build/viterbi/formal
SBY ?= sby

.PHONY: formal-viterbi

formal-viterbi:
	@mkdir -p $(VITERBI_FORMAL_DIR)
	@echo "formal-viterbi: pg_vit_acs spread by k-induction at depth 3 (two states), exact selection by BMC at depth 5, four-state spread by k-induction at depth 3"
	@for task in spread exact spread4; do \
		TMPDIR=/tmp $(SBY) -f -d $(VITERBI_FORMAL_DIR)/$$task dv/formal/viterbi/pg_vit_acs.sby $$task \
			> $(VITERBI_FORMAL_DIR)/$$task.log 2>&1; \
		grep -q "^PASS" $(VITERBI_FORMAL_DIR)/$$task/status \
			|| { echo "formal-viterbi: task $$task not passed"; tail -5 $(VITERBI_FORMAL_DIR)/$$task.log; exit 1; }; \
		echo "formal-viterbi: task $$task passed"; \
	done
