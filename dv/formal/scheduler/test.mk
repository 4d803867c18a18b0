SCHED_FORMAL_DIR := build/control/formal_scheduler
SBY ?= sby

.PHONY: formal-scheduler

formal-scheduler:
	@mkdir -p build/control
	@echo "formal-scheduler: pg_scheduler at 4 channels, k-induction depth 12 (smtbmc yices)"
	TMPDIR=/tmp $(SBY) -f -d $(SCHED_FORMAL_DIR) dv/formal/scheduler/pg_scheduler.sby prove
	@grep -q "^PASS" $(SCHED_FORMAL_DIR)/status || { echo "formal-scheduler: proof not passed"; exit 1; }
	@echo "formal-scheduler: service bound, spacing, in-flight and eligibility proved by 12-step induction"
