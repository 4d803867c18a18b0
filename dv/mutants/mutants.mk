MUTANT_CI_TESTS ?=

.PHONY: mutants mutants-draw mutants-ci

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --count 30

mutants-ci:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --tests "$(MUTANT_CI_TESTS)"
