VERILATOR ?= verilator

LOOPS_BUILD := build/loops
LOOPS_RTL := rtl/pg_pkg.sv rtl/pg_det_queue.sv rtl/pg_det_project.sv rtl/pg_det_masked_sum.sv rtl/pg_det_fdd.sv rtl/pg_det_ted.sv rtl/pg_det_lock_stats.sv rtl/pg_error_detectors.sv \
	rtl/pg_loop_gain.sv rtl/pg_lock_rules.sv rtl/pg_lock_window.sv rtl/pg_lock_monitor.sv rtl/pg_loop_filters.sv
LOOPS_DV := dv/checkers/pg_error_detectors_checker.sv dv/checkers/pg_lock_monitor_checker.sv \
	dv/checkers/pg_loop_filters_checker.sv \
	dv/unit/loops/tb_loops.sv
LOOPS_CXX := dv/unit/loops/tb_loops.cpp
# All of this bench is compiled at -O1 rather than with UNIT_OPT, which was no faster here.
# Verilator regenerates on every rebuild, because it kept stale output once after a merge changed the RTL.
LOOPS_VFLAGS := --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --top-module tb_loops -O2 --output-groups 0 \
	--no-skip-identical
LOOPS_SEED ?= 1
# --old-rules holds F at 0 and B at 1 or less for an RTL without the floor and loss runs
LOOPS_ARGS ?=

.PHONY: unit-loops

$(LOOPS_BUILD)/coherent/Vtb_loops: $(LOOPS_RTL) $(LOOPS_DV) $(LOOPS_CXX)
	@mkdir -p $(LOOPS_BUILD)/coherent
	$(VERILATOR) $(LOOPS_VFLAGS) -GCOHERENT=1 -CFLAGS "-O1 -DCOHERENT_BUILD=1" \
		--Mdir $(LOOPS_BUILD)/coherent $(LOOPS_RTL) $(LOOPS_DV) $(abspath $(LOOPS_CXX)) \
		> $(LOOPS_BUILD)/coherent.log 2>&1 || (tail -40 $(LOOPS_BUILD)/coherent.log; exit 1)

$(LOOPS_BUILD)/noncoherent/Vtb_loops: $(LOOPS_RTL) $(LOOPS_DV) $(LOOPS_CXX)
	@mkdir -p $(LOOPS_BUILD)/noncoherent
	$(VERILATOR) $(LOOPS_VFLAGS) -GCOHERENT=0 -CFLAGS "-O1 -DCOHERENT_BUILD=0" \
		--Mdir $(LOOPS_BUILD)/noncoherent $(LOOPS_RTL) $(LOOPS_DV) $(abspath $(LOOPS_CXX)) \
		> $(LOOPS_BUILD)/noncoherent.log 2>&1 || (tail -40 $(LOOPS_BUILD)/noncoherent.log; exit 1)

unit-loops: $(LOOPS_BUILD)/coherent/Vtb_loops $(LOOPS_BUILD)/noncoherent/Vtb_loops
	$(LOOPS_BUILD)/coherent/Vtb_loops +verilator+rand+reset+2 --seed=$(LOOPS_SEED) $(LOOPS_ARGS)
	$(LOOPS_BUILD)/noncoherent/Vtb_loops +verilator+rand+reset+2 --seed=$(LOOPS_SEED) $(LOOPS_ARGS)
