INGRESS_FORMAL_DIR := build/formal/ingress
SBY ?= sby

.PHONY: formal-ingress

FORMAL_TARGETS += formal-ingress

formal-ingress:
	@mkdir -p $(INGRESS_FORMAL_DIR)
	@echo "formal-ingress: write queue by k-induction at depth 4 (words), queue load bound by k-induction at depth 2 (load)"
	@for task in words load; do \
		rm -rf $(INGRESS_FORMAL_DIR)/$$task; \
		TMPDIR=/tmp $(SBY) -f -d $(INGRESS_FORMAL_DIR)/$$task dv/formal/ingress/pg_ingress.sby $$task \
			> $(INGRESS_FORMAL_DIR)/$$task.log 2>&1; \
		grep -q "^PASS" $(INGRESS_FORMAL_DIR)/$$task/status \
			|| { echo "formal-ingress: task $$task not passed"; tail -5 $(INGRESS_FORMAL_DIR)/$$task.log; exit 1; }; \
		echo "formal-ingress: task $$task passed"; \
	done
