EGRESS_BUILD := build/infra/unit-egress
EGRESS_SOURCES := rtl/pg_pkg.sv rtl/pg_egress_queue.sv rtl/pg_egress.sv \
	dv/checkers/pg_egress_checker.sv

VERILATOR ?= verilator

.PHONY: unit-egress
unit-egress:
	@mkdir -p $(EGRESS_BUILD)
	$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style --top-module pg_egress -Mdir $(EGRESS_BUILD) \
		$(UNIT_OPT) -o Vtb_egress $(EGRESS_SOURCES) dv/unit/egress/tb_egress.cpp
	$(EGRESS_BUILD)/Vtb_egress +verilator+rand+reset+2
