MUTANT_EQY_DIR := build/formal/mutants
MUTANT_EQY_IDS := 14 23
EQY ?= eqy
EQY_JOBS ?= $(JOBS)

.PHONY: mutants-equivalence

FORMAL_TARGETS += mutants-equivalence

# each waived mutant is applied to a copy and checked against the original module
mutants-equivalence:
	@mkdir -p $(MUTANT_EQY_DIR)
	@for id in $(MUTANT_EQY_IDS); do \
		$(PYTHON) dv/formal/mutants/apply_mutant.py --id $$id --out $(MUTANT_EQY_DIR)/m$$id \
			|| { echo "mutants-equivalence: mutant $$id could not be applied"; exit 1; }; \
		TMPDIR=/tmp $(EQY) -f -j $(EQY_JOBS) -d $(MUTANT_EQY_DIR)/m$$id/eqy dv/formal/mutants/m$$id.eqy \
			> $(MUTANT_EQY_DIR)/m$$id.log 2>&1; \
		grep -q "DONE (PASS" $(MUTANT_EQY_DIR)/m$$id.log \
			|| { echo "mutants-equivalence: mutant $$id not proved equivalent"; tail -5 $(MUTANT_EQY_DIR)/m$$id.log; exit 1; }; \
		echo "mutants-equivalence: mutant $$id proved equivalent by eqy ($(MUTANT_EQY_DIR)/m$$id.log)"; \
	done
