INGRESS_FORMAL_DIR := build/formal/ingress
FORMAL_JOBS ?= $(JOBS)
SBY ?= sby

.PHONY: formal-ingress

FORMAL_TARGETS += formal-ingress

formal-ingress:
	@mkdir -p $(INGRESS_FORMAL_DIR)
	@echo "formal-ingress: write queue by k-induction at depth 4 (words), queue load bound by k-induction at depth 2 (load)"
	@printf '%s\n' words load | xargs -P $(FORMAL_JOBS) -I{} sh -c \
		'rm -rf $(INGRESS_FORMAL_DIR)/{}; TMPDIR=/tmp $(SBY) -f -d $(INGRESS_FORMAL_DIR)/{} dv/formal/ingress/pg_ingress.sby {} \
		> $(INGRESS_FORMAL_DIR)/{}.log 2>&1; true'
	@failed=0; \
	for task in words load; do \
		seconds=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $(INGRESS_FORMAL_DIR)/$$task.log | tail -1); \
		if grep -q "^PASS" $(INGRESS_FORMAL_DIR)/$$task/status 2>/dev/null; then \
			echo "formal-ingress: task $$task passed in $${seconds:-?} s of CPU time"; \
		else \
			echo "formal-ingress: task $$task not passed"; tail -5 $(INGRESS_FORMAL_DIR)/$$task.log; \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	test $$failed -eq 0
