VERILATOR ?= verilator
FRONT_END_BUILD := build/front/unit
FRONT_END_CXXFLAGS ?= -std=c++17
FRONT_END_SOURCES := rtl/pg_pkg.sv rtl/pg_sine_table.sv rtl/pg_front_queue.sv \
	rtl/pg_nco_derotator.sv rtl/pg_farrow.sv rtl/pg_front_end.sv \
	dv/checkers/pg_front_end_checker.sv dv/unit/front_end/pg_front_end_harness.sv

.PHONY: unit-front-end

unit-front-end:
	@mkdir -p $(FRONT_END_BUILD)
	$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
		-Wno-fatal --top-module pg_front_end_harness -Mdir $(FRONT_END_BUILD) \
		$(UNIT_OPT) -CFLAGS "$(FRONT_END_CXXFLAGS)" -o Vtb_front_end \
		$(FRONT_END_SOURCES) dv/unit/front_end/tb_front_end.cpp > $(FRONT_END_BUILD)/build.log 2>&1 \
		|| { tail -40 $(FRONT_END_BUILD)/build.log; exit 1; }
	$(FRONT_END_BUILD)/Vtb_front_end +verilator+rand+reset+2 +verilator+seed+11
