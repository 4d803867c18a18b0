VERILATOR ?= verilator
MF_BANK_BUILD := build/mf/unit
MF_BANK_SEEDS ?= 1 2 3
MF_BANK_JOBS ?= 100000
MF_BANK_CXXFLAGS ?= -std=c++17
MF_BANK_SOURCES := rtl/pg_pkg.sv rtl/pg_ram_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/pg_mf_lane.sv rtl/pg_mf_bank.sv \
	dv/checkers/pg_mf_bank_checker.sv dv/unit/mf_bank/pg_mf_bank_tb.sv

.PHONY: unit-mf-bank

unit-mf-bank:
	@mkdir -p $(MF_BANK_BUILD)
	$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) -Wall -Wno-UNUSEDPARAM --assert \
		--x-assign unique --x-initial unique --top-module pg_mf_bank_tb \
		-Mdir $(MF_BANK_BUILD) -o Vpg_mf_bank_tb $(UNIT_OPT) -CFLAGS "$(MF_BANK_CXXFLAGS)" \
		$(MF_BANK_SOURCES) $(CURDIR)/dv/unit/mf_bank/tb_mf_bank.cpp
	@set -e; for seed in $(MF_BANK_SEEDS); do \
		log=$(MF_BANK_BUILD)/seed$$seed.log; \
		status=0; \
		$(MF_BANK_BUILD)/Vpg_mf_bank_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
			+seed=$$seed +jobs=$(MF_BANK_JOBS) > $$log 2>&1 || status=$$?; \
		cat $$log; \
		test $$status -eq 0; \
		grep -q "^[0-9]* passed, 0 failed$$" $$log; \
	done
