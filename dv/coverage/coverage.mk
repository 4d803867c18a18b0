COVERAGE_TARGET ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage

# Every top-level simulation on the coverage harness writes its database as it runs under test-top's
# rules, and the longest tests run on the plain harness without one.
# The unit benches add the cover points that the top level does not reach.
COVERAGE_UNIT_RUNS := egress apb_regs
COVERAGE_TOP_RUNS = $(foreach run,$(TOP_TB_RUNS) $(TOP_TB_TARGET_RUNS),\
	$(if $(filter $(TOP_TB_PLAIN_TESTS),$(call top_tb_test,$(run))),,$(run)))
COVERAGE_RUNS = $(addprefix top:,$(COVERAGE_TOP_RUNS)) $(addprefix unit:,$(COVERAGE_UNIT_RUNS))
COVERAGE_NAMES = $(addprefix top.,$(call top_tb_units,$(COVERAGE_TOP_RUNS))) \
	$(addprefix unit.,$(COVERAGE_UNIT_RUNS))
coverage_empty :=
coverage_space := $(coverage_empty) $(coverage_empty)

COVERAGE_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user

.PHONY: coverage coverage-run coverage-merge coverage-bins

coverage: coverage-merge
	$(PYTHON) dv/coverage/report.py --lines $(COVERAGE_DIR)/line.info \
		--branches $(COVERAGE_DIR)/branch.info --data $(COVERAGE_DIR)/merged.dat \
		--exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) \
		--plan doc/verification.rst --data-dir $(COVERAGE_DATA) \
		$(foreach run,$(COVERAGE_RUNS),--run $(run)) \
		| tee $(COVERAGE_DIR)/report.txt

# unit benches that reach cover points the top level does not
COVERAGE_UNIT_DIR := $(COVERAGE_DIR)/unit
COVERAGE_UNIT_SV := dv/coverage/pg_coverage_dump.sv dv/coverage/pg_coverage_snapshot.sv \
	dv/coverage/pg_unit_coverage_binds.sv
COVERAGE_EGRESS_SV := rtl/pg_pkg.sv rtl/pg_egress_queue.sv rtl/pg_egress.sv \
	dv/checkers/pg_egress_checker.sv dv/coverage/pg_egress_cover_points.sv $(COVERAGE_UNIT_SV)
COVERAGE_APB_REGS_SV := rtl/pg_pkg.sv rtl/pg_profile_store.sv rtl/pg_admission.sv \
	rtl/pg_apb_channel.sv rtl/pg_apb_regs.sv dv/checkers/pg_apb_regs_checker.sv \
	dv/unit/apb_regs/tb_apb_regs.sv dv/coverage/pg_apb_regs_cover_points.sv $(COVERAGE_UNIT_SV)

$(COVERAGE_UNIT_DIR)/egress/Vtb_egress: $(COVERAGE_EGRESS_SV) dv/unit/egress/tb_egress.cpp \
		dv/coverage/coverage_dump.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(COVERAGE_FLAGS) -j $(BUILD_JOBS) --top-module pg_egress -Mdir $(@D) \
		$(UNIT_OPT) -o Vtb_egress $(COVERAGE_EGRESS_SV) \
		$(CURDIR)/dv/unit/egress/tb_egress.cpp $(CURDIR)/dv/coverage/coverage_dump.cpp \
		> $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "coverage: unit-egress build failed"; exit 1; }

$(COVERAGE_UNIT_DIR)/apb_regs/Vtb_apb_regs: $(COVERAGE_APB_REGS_SV) dv/unit/apb_regs/test_apb_regs.cpp \
		dv/coverage/coverage_dump.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(COVERAGE_FLAGS) -j $(BUILD_JOBS) -Wno-UNUSEDPARAM -Wno-VARHIDDEN \
		--top-module tb_apb_regs -Mdir $(@D) $(UNIT_OPT) -CFLAGS "-I$(CURDIR)/include" -o Vtb_apb_regs \
		$(COVERAGE_APB_REGS_SV) $(CURDIR)/dv/unit/apb_regs/test_apb_regs.cpp \
		$(CURDIR)/dv/coverage/coverage_dump.cpp \
		> $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "coverage: unit-apb-regs build failed"; exit 1; }

coverage-bins: top-tb-bins $(COVERAGE_UNIT_DIR)/egress/Vtb_egress $(COVERAGE_UNIT_DIR)/apb_regs/Vtb_apb_regs

# unit bench runs
$(COVERAGE_DIR)/logs/unit.egress.log: $(COVERAGE_UNIT_DIR)/egress/Vtb_egress FORCE
	@mkdir -p $(@D) $(COVERAGE_DATA)
	@rm -f $(COVERAGE_DATA)/unit.egress.*.dat
	@PG_COVERAGE_FILE=$(COVERAGE_DATA)/unit.egress $< +verilator+rand+reset+2 > $@ 2>&1 || true

$(COVERAGE_DIR)/logs/unit.apb_regs.log: $(COVERAGE_UNIT_DIR)/apb_regs/Vtb_apb_regs FORCE
	@mkdir -p $(@D) $(COVERAGE_DATA)
	@rm -f $(COVERAGE_DATA)/unit.apb_regs.*.dat
	@PG_COVERAGE_FILE=$(COVERAGE_DATA)/unit.apb_regs $< +verilator+rand+reset+2 +verilator+seed+11 > $@ 2>&1 || true

# A run that leaves no verdict or no database stops the target, and the verdicts themselves are
# judged by test-top and the unit tests. Databases that no present run wrote are removed first,
# because the report reads every top-level database in the folder.
coverage-run: top-tb-simulations $(addprefix $(COVERAGE_DIR)/logs/unit.,$(addsuffix .log,$(COVERAGE_UNIT_RUNS)))
	@find $(COVERAGE_DATA) -maxdepth 1 -name "*.dat" \
		| { grep -vE "/($(subst $(coverage_space),|,$(subst .,\.,$(COVERAGE_NAMES))))\.[0-9]+\.([0-9]+|snapshot)\.dat$$" || true; } \
		| xargs -r rm -f
	@missing=0; \
	for name in $(COVERAGE_NAMES); do \
		case $$name in top.*) log=$(TOP_TB_LOGS)/$${name#top.}.log ;; *) log=$(COVERAGE_DIR)/logs/$$name.log ;; esac; \
		verdict=$$({ grep -E "^(PASS|FAIL) |^[0-9]+ passed, [0-9]+ failed$$" $$log 2> /dev/null || true; } | tail -1); \
		echo "$$name: $${verdict:-no verdict}"; \
		if [ -z "$$verdict" ] || ! ls $(COVERAGE_DATA)/$$name.*.dat > /dev/null 2>&1; then \
			echo "coverage: run $$name left no verdict or no coverage data"; missing=$$((missing + 1)); \
		fi; \
	done; \
	test $$missing -eq 0

coverage-merge: coverage-run
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)/*.dat
	$(VERILATOR_COVERAGE) --filter-type line --write-info $(COVERAGE_DIR)/line.info \
		$(COVERAGE_DIR)/merged.dat
	$(VERILATOR_COVERAGE) --filter-type branch --write-info $(COVERAGE_DIR)/branch.info \
		$(COVERAGE_DIR)/merged.dat
	@rm -rf $(COVERAGE_DIR)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat
