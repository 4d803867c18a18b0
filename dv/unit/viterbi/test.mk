VITERBI_UNIT_DIR := build/viterbi/unit
VITERBI_UNIT_SEEDS := 1 2 3
VERILATOR ?= verilator

VITERBI_UNIT_RTL := rtl/pg_pkg.sv rtl/macros/fakeregfile_64x64.sv rtl/pg_ram_1r1w.sv \
	rtl/pg_bmu_project.sv rtl/pg_bmu.sv rtl/pg_vit_acs.sv rtl/pg_vit_best.sv \
	rtl/pg_vit_reference.sv rtl/pg_viterbi.sv
VITERBI_UNIT_DV := dv/checkers/pg_bmu_checker.sv dv/checkers/pg_viterbi_checker.sv \
	dv/unit/viterbi/tb_viterbi.sv
VITERBI_UNIT_CPP := dv/unit/viterbi/test_viterbi.cpp dv/unit/viterbi/viterbi_model.cpp

.PHONY: unit-viterbi

# one build per flavour, each run on every seed
unit-viterbi:
	@for coherent in 1 0; do \
		dir=$(VITERBI_UNIT_DIR)/coherent$$coherent; \
		mkdir -p $$dir; \
		echo "build COHERENT=$$coherent"; \
		$(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --x-assign unique --x-initial unique \
			-Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -GCOHERENT=$$coherent \
			$(UNIT_OPT) -CFLAGS "-I$(CURDIR)/dv/unit/viterbi -DCOHERENT_BUILD=$$coherent" \
			--Mdir $$dir --top-module tb_viterbi $(VITERBI_UNIT_RTL) $(VITERBI_UNIT_DV) \
			$(addprefix $(CURDIR)/,$(VITERBI_UNIT_CPP)) -o test_viterbi > $$dir/build.log 2>&1 \
			|| { tail -20 $$dir/build.log; exit 1; }; \
		for seed in $(VITERBI_UNIT_SEEDS); do \
			echo "COHERENT=$$coherent seed $$seed"; \
			$$dir/test_viterbi +verilator+rand+reset+2 +verilator+seed+$$seed \
				+seed=$$seed || exit 1; \
		done; \
	done
