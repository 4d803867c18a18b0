# BUILD=noncoherent builds the bench with COHERENT cleared in a folder of its own
apb_unit_noncoherent = $(filter noncoherent,$(BUILD))
APB_UNIT_DIR = build/control/unit_apb_regs$(if $(apb_unit_noncoherent),_noncoherent)
APB_UNIT_COHERENT = $(if $(apb_unit_noncoherent),0,1)

VERILATOR ?= verilator

.PHONY: unit-apb-regs

unit-apb-regs:
	@mkdir -p $(APB_UNIT_DIR)
	$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
		-Wno-fatal -Wno-UNUSEDPARAM -Wno-VARHIDDEN \
		-GCOHERENT=$(APB_UNIT_COHERENT) $(UNIT_OPT) \
		-CFLAGS "-I$(CURDIR)/include -DPG_UNIT_COHERENT=$(APB_UNIT_COHERENT)" \
		--Mdir $(APB_UNIT_DIR) --top-module tb_apb_regs \
		rtl/pg_pkg.sv rtl/pg_profile_store.sv rtl/pg_admission.sv rtl/pg_apb_channel.sv \
		rtl/pg_apb_regs.sv dv/checkers/pg_apb_regs_checker.sv dv/unit/apb_regs/tb_apb_regs.sv \
		dv/unit/apb_regs/test_apb_regs.cpp -o test_apb_regs > $(APB_UNIT_DIR)/build.log
	$(APB_UNIT_DIR)/test_apb_regs +verilator+rand+reset+2 +verilator+seed+11
