SCHED_UNIT_DIR := build/control/unit_scheduler
VERILATOR ?= verilator

.PHONY: unit-scheduler

unit-scheduler:
	@mkdir -p $(SCHED_UNIT_DIR)
	$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-UNUSEDPARAM -Wno-VARHIDDEN \
		$(UNIT_OPT) --Mdir $(SCHED_UNIT_DIR) --top-module tb_scheduler \
		rtl/pg_pkg.sv rtl/pg_scheduler_arbiter.sv rtl/pg_scheduler.sv \
		dv/checkers/pg_scheduler_checker.sv dv/unit/scheduler/tb_scheduler.sv \
		dv/unit/scheduler/test_scheduler.cpp -o test_scheduler > $(SCHED_UNIT_DIR)/build.log
	$(SCHED_UNIT_DIR)/test_scheduler +verilator+rand+reset+2 +verilator+seed+7
