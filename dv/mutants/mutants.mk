MUTANT_CI_TESTS ?=

.PHONY: mutants mutants-draw mutants-ci

mutants:
	$(PYTHON) scripts/mutants.py run

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --count 30

mutants-ci:
	$(PYTHON) scripts/mutants.py run --tests "$(MUTANT_CI_TESTS)"
