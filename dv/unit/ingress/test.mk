INGRESS_BUILD := build/infra/unit-ingress
INGRESS_RAM_BUILD := build/infra/unit-ingress-ram
INGRESS_SOURCES := rtl/pg_pkg.sv rtl/macros/fakeram7_256x256.sv rtl/pg_ram_1rw.sv \
	rtl/pg_reset_sync.sv rtl/pg_ingress_write_queue.sv rtl/pg_sample_fifo.sv rtl/pg_ingress.sv \
	dv/checkers/pg_ingress_checker.sv dv/checkers/pg_softreset_checker.sv dv/unit/ingress/tb_ingress.sv
INGRESS_RAM_SOURCES := rtl/macros/fakeram7_256x256.sv rtl/macros/fakeregfile_64x64.sv \
	rtl/pg_ram_1rw.sv rtl/pg_ram_1r1w.sv dv/unit/ingress/tb_ram_case.sv \
	dv/unit/ingress/tb_ram_wrappers.sv
INGRESS_VERILATOR_FLAGS := -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style $(UNIT_OPT)

VERILATOR ?= verilator

.PHONY: unit-ingress
unit-ingress:
	@mkdir -p $(INGRESS_BUILD) $(INGRESS_RAM_BUILD)
	$(VERILATOR) --binary --timing $(INGRESS_VERILATOR_FLAGS) --top-module tb_ram_wrappers \
		-Mdir $(INGRESS_RAM_BUILD) -o Vtb_ram_wrappers $(INGRESS_RAM_SOURCES)
	$(INGRESS_RAM_BUILD)/Vtb_ram_wrappers +verilator+rand+reset+2
	$(VERILATOR) --cc --exe --build $(INGRESS_VERILATOR_FLAGS) --top-module tb_ingress \
		-Mdir $(INGRESS_BUILD) -o Vtb_ingress $(INGRESS_SOURCES) \
		dv/unit/ingress/tb_ingress.cpp
	$(INGRESS_BUILD)/Vtb_ingress +verilator+rand+reset+2
