APB_UNIT_DIR := build/control/unit_apb_regs
VERILATOR ?= verilator

.PHONY: unit-apb-regs

unit-apb-regs:
	@mkdir -p $(APB_UNIT_DIR)
	$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-UNUSEDPARAM -Wno-VARHIDDEN \
		$(UNIT_OPT) -CFLAGS "-I$(CURDIR)/include" --Mdir $(APB_UNIT_DIR) --top-module tb_apb_regs \
		rtl/pg_pkg.sv rtl/pg_profile_store.sv rtl/pg_admission.sv rtl/pg_apb_channel.sv \
		rtl/pg_apb_regs.sv dv/checkers/pg_apb_regs_checker.sv dv/unit/apb_regs/tb_apb_regs.sv \
		dv/unit/apb_regs/test_apb_regs.cpp -o test_apb_regs > $(APB_UNIT_DIR)/build.log
	$(APB_UNIT_DIR)/test_apb_regs +verilator+rand+reset+2 +verilator+seed+11
