VERILATOR ?= verilator
CXX ?= g++

TOP_TB_DIR := build/top
TOP_TB_LOGS := $(TOP_TB_DIR)/logs
TOP_TB_SIM_F ?= rtl/pg_sim.f
TOP_TB_SEED ?= 1
KNOWN_ISSUES ?= dv/known_issues.txt
# test groups each live in dv/tb/tests_<group>.cpp and list their runs in dv/tb/runs_<group>.mk
TOP_TB_GROUPS ?= $(patsubst dv/tb/tests_%.cpp,%,$(wildcard dv/tb/tests_*.cpp))
TOP_TB_SOURCES := dv/tb/tb_top.cpp dv/tb/top_tests.cpp dv/tb/top_bench.cpp dv/tb/cpm_modulator.cpp \
	dv/model/pg_model.cpp $(foreach group,$(TOP_TB_GROUPS),dv/tb/tests_$(group).cpp)
TOP_TB_HEADERS := dv/tb/top_tests.h dv/tb/top_bench.h dv/tb/cpm_modulator.h dv/model/pg_model.h
TOP_TB_CFLAGS := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb

# build:test pairs; the noncoherent build runs the bit-exact subset
TOP_TB_RUNS := coherent:acquire_12db coherent:acquire_8db coherent:track_12db coherent:track_8db coherent:rates coherent:global_reset \
	coherent:backpressure coherent:soft_reset coherent:reconfigure coherent:flood coherent:full_load \
	coherent:detect_segment coherent:scurve_ted coherent:scurve_ped coherent:scurve_fdd coherent:scurve_monitor \
	coherent:probe_false_crossing noncoherent:rates noncoherent:soft_reset noncoherent:reconfigure noncoherent:full_load \
	noncoherent:scurve_ted noncoherent:scurve_ped noncoherent:scurve_fdd noncoherent:scurve_monitor \
	coherent:scurve_2rc_ted coherent:scurve_2rc_ped coherent:scurve_2rc_fdd coherent:scurve_2rc_monitor \
	coherent:scurve_3rc_ted coherent:scurve_3rc_ped coherent:scurve_3rc_fdd coherent:scurve_3rc_monitor \
	coherent:scurve_3rc_false noncoherent:scurve_2rc_ted noncoherent:scurve_2rc_fdd noncoherent:scurve_2rc_monitor \
	noncoherent:scurve_3rc_ted noncoherent:scurve_3rc_fdd noncoherent:scurve_3rc_monitor

-include $(foreach group,$(TOP_TB_GROUPS),dv/tb/runs_$(group).mk)

TOP_TB_BUILDS := coherent noncoherent
TOP_TB_coherent_PARAM := 1
TOP_TB_noncoherent_PARAM := 0

.PHONY: test-top unit-model top-tb-bins top-tb-sim-list top-tb-simulations coverage-top-bin FORCE

unit-model: $(TOP_TB_DIR)/model_check
	$(TOP_TB_DIR)/model_check

$(TOP_TB_DIR)/model_check: dv/tb/model_check.cpp dv/model/pg_model.cpp dv/model/pg_model.h
	@mkdir -p $(TOP_TB_DIR)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -o $@ dv/tb/model_check.cpp dv/model/pg_model.cpp

top-tb-sim-list:
	@test -f $(TOP_TB_SIM_F) || { echo "test-top: file list $(TOP_TB_SIM_F) is missing"; exit 1; }


# Every top-level simulation runs once. Most run on the harness with line and cover-point coverage,
# which checks the run and writes its coverage database, and the longest on the plain harness above.
COVERAGE_DIR := build/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_TOP_SOURCES := $(TOP_TB_SOURCES) dv/coverage/coverage_dump.cpp
COVERAGE_TOP_SV := dv/coverage/pg_coverage_dump.sv
TOP_TB_HARNESS_coherent := $(COVERAGE_DIR)/top/Vtb_top
TOP_TB_HARNESS_noncoherent := $(COVERAGE_DIR)/noncoherent/Vtb_top
TOP_TB_HARNESSES := $(foreach build,$(TOP_TB_BUILDS),$(TOP_TB_HARNESS_$(build)))

# The generated functions are split, because the few of 10,000 to 20,000 lines take the compiler far
# longer than the calls cost. Fast code and the runtime are linked with link-time optimization so
# that the assertion control query, which every assertion makes, is inlined. Slow code runs once
# and is built at -O0.
# every simulation waits for these two builds, so each takes all the jobs
TOP_TB_BUILD_JOBS ?= $(JOBS)
top_tb_harness_flags = --output-split-cfuncs 1000 -MAKEFLAGS "OPT_FAST='-O2 -flto $(1)' OPT_GLOBAL='-O2 -flto $(1)' \
	OPT_SLOW=-O0" -LDFLAGS "-O2 -flto=$(TOP_TB_BUILD_JOBS) $(1)"

# Each harness is built twice. The first build is instrumented and runs one short test, and the
# second is optimized with the profile it wrote, which takes a third to a half off the CPU time of a
# clock cycle. The objects of the first build are removed, because they were compiled with the other
# flags. The verdict of the training run is not used, and the test runs again in test-top. The
# instrumented build skips link-time optimization, which saves a fifth of its time and gives the
# same profile, because the counters are placed before the link.
# The harnesses are compiled without ccache. A cached instrumented object from one harness keeps
# the profile path of the harness that compiled it, so its counters land in the wrong folder and
# the optimized build then stops on a profile that does not match its source.
TOP_TB_TRAINING ?= reconfigure
TOP_TB_PROFILE_GENERATE := -fprofile-generate -fno-lto
TOP_TB_PROFILE_USE := -fprofile-use -fprofile-partial-training -Wno-missing-profile
top_tb_train = rm -f $(addprefix $(1)/,build.log *.gcda *.o *.a *.gch)
top_tb_trained = $(2) $(1)/Vtb_train $(TOP_TB_TRAINING) --seed 1 > $(1)/training.log 2>&1 || true; \
	rm -f $(addprefix $(1)/,*.o *.a *.gch Vtb_train)

top_tb_coverage_verilate = OBJCACHE= $(VERILATOR) --cc --exe --build -j $(TOP_TB_BUILD_JOBS) --assert --x-assign unique \
	--x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module pg_cpm_demod \
	-GCOHERENT=$(TOP_TB_$(TOP_TB_BUILD)_PARAM) --coverage-line --coverage-user $(call top_tb_harness_flags,$(1)) \
	-f $(TOP_TB_SIM_F) $(COVERAGE_TOP_SV) -Mdir $(@D) -o $(2) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -DPG_TB_COHERENT=$(TOP_TB_$(TOP_TB_BUILD)_PARAM)" \
	$(addprefix $(CURDIR)/,$(COVERAGE_TOP_SOURCES)) >> $(@D)/build.log 2>&1 \
	|| { tail -30 $(@D)/build.log; echo "test-top: $(TOP_TB_BUILD) build failed"; exit 1; }

$(TOP_TB_HARNESS_coherent): private TOP_TB_BUILD := coherent
$(TOP_TB_HARNESS_noncoherent): private TOP_TB_BUILD := noncoherent

# the file list is checked in the recipe, because an order-only step would let shorter jobs start first
$(TOP_TB_HARNESSES): $(COVERAGE_TOP_SOURCES) $(COVERAGE_TOP_SV) $(TOP_TB_HEADERS) \
		$(wildcard rtl/*.sv rtl/macros/*.sv dv/checkers/*.sv)
	@test -f $(TOP_TB_SIM_F) || { echo "test-top: file list $(TOP_TB_SIM_F) is missing"; exit 1; }
	@mkdir -p $(@D)
	@$(call top_tb_train,$(@D))
	$(call top_tb_coverage_verilate,$(TOP_TB_PROFILE_GENERATE),Vtb_train)
	$(call top_tb_trained,$(@D),PG_COVERAGE_FILE=$(@D)/training)
	$(call top_tb_coverage_verilate,$(TOP_TB_PROFILE_USE),Vtb_top)

# The harness without coverage runs a clock cycle in about half the time. It runs the longest
# tests, and the shorter runs reach the coverage target and every cover point without them.
TOP_TB_PLAIN_HARNESSES := $(foreach build,$(TOP_TB_BUILDS),$(TOP_TB_DIR)/$(build)/Vtb_top)
TOP_TB_PLAIN_TESTS += mode_change noise_only noise_only_3rc ber_2rc_h14 ber_3rc_h12 isolate_reconfigure \
	isolate_flood isolate_noise reset_neighbours reset_in_flight slow_channel pull_in

top_tb_plain_verilate = OBJCACHE= $(VERILATOR) --cc --exe --build -j $(TOP_TB_BUILD_JOBS) --assert --x-assign unique \
	--x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module pg_cpm_demod -GCOHERENT=$(TOP_TB_$*_PARAM) \
	$(call top_tb_harness_flags,$(1)) -f $(TOP_TB_SIM_F) -Mdir $(TOP_TB_DIR)/$* -o $(2) \
	-CFLAGS "$(TOP_TB_CFLAGS) -DPG_TB_COHERENT=$(TOP_TB_$*_PARAM)" \
	$(addprefix $(CURDIR)/,$(TOP_TB_SOURCES)) >> $(TOP_TB_DIR)/$*/build.log 2>&1 \
	|| { tail -30 $(TOP_TB_DIR)/$*/build.log; echo "test-top: $* build failed"; exit 1; }

$(TOP_TB_DIR)/%/Vtb_top: $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(wildcard rtl/*.sv rtl/macros/*.sv dv/checkers/*.sv)
	@test -f $(TOP_TB_SIM_F) || { echo "test-top: file list $(TOP_TB_SIM_F) is missing"; exit 1; }
	@mkdir -p $(TOP_TB_DIR)/$*
	@$(call top_tb_train,$(TOP_TB_DIR)/$*)
	$(call top_tb_plain_verilate,$(TOP_TB_PROFILE_GENERATE),Vtb_train)
	$(call top_tb_trained,$(TOP_TB_DIR)/$*)
	$(call top_tb_plain_verilate,$(TOP_TB_PROFILE_USE),Vtb_top)

top-tb-bins: $(TOP_TB_HARNESSES) $(TOP_TB_PLAIN_HARNESSES)

coverage-top-bin: $(TOP_TB_HARNESS_coherent)

# runs and simulations
# A run build:test is one simulation with the log build.test.log, or, with TOP_TB_PARTS_<test> := N,
# the simulations build.test.K.log for K = 1..N, joined into build.test.log. Fragments add the runs
# of their own targets to TOP_TB_TARGET_RUNS and their longest tests to TOP_TB_FIRST.
TOP_TB_TARGET_RUNS ?=
TOP_TB_SHARED_FIRST ?=
TOP_TB_FIRST += mode_change noise_only_3rc noise_only ber_3rc_h12 ber_2rc_h14 slow_channel
TOP_TB_NUMBERS := $(shell seq 100)

top_tb_test = $(lastword $(subst :, ,$(1)))
top_tb_count = $(wordlist 1,$(1),$(TOP_TB_NUMBERS))
top_tb_units = $(foreach run,$(1),$(if $(TOP_TB_PARTS_$(call top_tb_test,$(run))),\
	$(addprefix $(subst :,.,$(run)).,$(call top_tb_count,$(TOP_TB_PARTS_$(call top_tb_test,$(run))))),\
	$(subst :,.,$(run))))
top_tb_ordered = $(foreach test,$(TOP_TB_FIRST),$(filter %:$(test),$(1))) \
	$(filter-out $(addprefix %:,$(TOP_TB_FIRST)),$(1))
top_tb_logs = $(addprefix $(TOP_TB_LOGS)/,$(addsuffix .log,$(subst :,.,$(1))))

# one simulation
top_tb_name = $(basename $(notdir $@))
top_tb_build = $(word 1,$(subst ., ,$(top_tb_name)))
top_tb_run = $(word 2,$(subst ., ,$(top_tb_name)))
top_tb_part = $(word 3,$(subst ., ,$(top_tb_name)))
top_tb_shared = $(TOP_TB_LOGS)/$(top_tb_build).$(top_tb_run).shared
top_tb_plain = $(filter $(TOP_TB_PLAIN_TESTS),$(top_tb_run))
top_tb_harness = $(if $(top_tb_plain),$(TOP_TB_DIR)/$(top_tb_build)/Vtb_top,$(TOP_TB_HARNESS_$(top_tb_build)))
top_tb_arguments = $(top_tb_run) --seed $(TOP_TB_SEED) $(if $(top_tb_part),\
	--part $(top_tb_part)/$(TOP_TB_PARTS_$(top_tb_run)) --shared-run $(top_tb_shared))

# Part 1 of a test in TOP_TB_SHARED_FIRST removes the shared file first, so a part 1 that fails
# leaves the later parts nothing to read instead of the file of an earlier run.
define top_tb_simulate
@mkdir -p $(@D) $(COVERAGE_DATA)
@rm -f $(COVERAGE_DATA)/top.$(top_tb_name).*.dat \
	$(if $(and $(filter 1,$(top_tb_part)),$(filter $(top_tb_run),$(TOP_TB_SHARED_FIRST))),$(top_tb_shared))
@status=0; $(if $(top_tb_plain),,PG_COVERAGE_FILE=$(COVERAGE_DATA)/top.$(top_tb_name)) $(top_tb_harness) \
	$(top_tb_arguments) > $@ 2>&1 || status=$$?; \
	grep -qE "^(PASS|FAIL) " $@ || echo "FAIL $(top_tb_name) (no verdict, exit $$status)" >> $@
endef

$(foreach build,$(TOP_TB_BUILDS),$(eval $(TOP_TB_LOGS)/$(build).%.log: FORCE | $(TOP_TB_HARNESS_$(build)) \
	$(TOP_TB_DIR)/$(build)/Vtb_top ; $$(top_tb_simulate)))

# joined parts of a split test
# a join that fails or gives no verdict still leaves a log, with a FAIL line
define top_tb_join
$(call top_tb_logs,$(1)): $(call top_tb_logs,$(call top_tb_units,$(1)))
	@status=0; $$(PYTHON) dv/tb/join_parts.py --name $(subst :,.,$(1)) $$^ > $$@ 2>&1 || status=$$$$?; \
	grep -qE "^(PASS|FAIL) " $$@ && [ $$$$status -eq 0 ] || \
	echo "FAIL $(subst :,.,$(1)) (parts not joined, exit $$$$status)" >> $$@

$(if $(filter $(call top_tb_test,$(1)),$(TOP_TB_SHARED_FIRST)),\
$(wordlist 2,$(words $(call top_tb_units,$(1))),$(call top_tb_logs,$(call top_tb_units,$(1)))): \
	| $(firstword $(call top_tb_logs,$(call top_tb_units,$(1)))))
endef

# A test of TOP_TB_SHARED_FIRST runs as one job, part 1 and then the later parts side by side, so
# that make cannot start the later parts long after part 1 has written the shared run.
top_tb_part_log = $(TOP_TB_LOGS)/$(1).$(2).$(3).log
top_tb_part_plain = $(filter $(TOP_TB_PLAIN_TESTS),$(2))
define top_tb_part_line
status=0; $(if $(top_tb_part_plain),,PG_COVERAGE_FILE=$(COVERAGE_DATA)/top.$(1).$(2).$(3)) \
	$(if $(top_tb_part_plain),$(TOP_TB_DIR)/$(1)/Vtb_top,$(TOP_TB_HARNESS_$(1))) $(2) --seed $(TOP_TB_SEED) \
	--part $(3)/$(TOP_TB_PARTS_$(2)) --shared-run $(TOP_TB_LOGS)/$(1).$(2).shared \
	> $(top_tb_part_log) 2>&1 || status=$$$$?; grep -qE "^(PASS|FAIL) " $(top_tb_part_log) \
	|| echo "FAIL $(1).$(2).$(3) (no verdict, exit $$$$status)" >> $(top_tb_part_log)
endef

define top_tb_shared_join
$(call top_tb_logs,$(1)): FORCE | $(TOP_TB_HARNESS_$(word 1,$(subst :, ,$(1)))) $(TOP_TB_DIR)/$(word 1,$(subst :, ,$(1)))/Vtb_top
	@mkdir -p $(TOP_TB_LOGS) $(COVERAGE_DATA)
	@rm -f $(COVERAGE_DATA)/top.$(subst :,.,$(1)).*.dat $(TOP_TB_LOGS)/$(subst :,.,$(1)).shared
	@$(call top_tb_part_line,$(word 1,$(subst :, ,$(1))),$(call top_tb_test,$(1)),1)
	@$(foreach part,$(wordlist 2,100,$(call top_tb_count,$(TOP_TB_PARTS_$(call top_tb_test,$(1))))),\
		( $(call top_tb_part_line,$(word 1,$(subst :, ,$(1))),$(call top_tb_test,$(1)),$(part)) ) & ) wait
	@status=0; $$(PYTHON) dv/tb/join_parts.py --name $(subst :,.,$(1)) \
		$(call top_tb_logs,$(call top_tb_units,$(1))) > $$@ 2>&1 || status=$$$$?; \
	grep -qE "^(PASS|FAIL) " $$@ && [ $$$$status -eq 0 ] || \
	echo "FAIL $(subst :,.,$(1)) (parts not joined, exit $$$$status)" >> $$@
endef
top_tb_sim_units = $(foreach run,$(1),$(if $(filter $(call top_tb_test,$(run)),$(TOP_TB_SHARED_FIRST)),\
	$(subst :,.,$(run)),$(call top_tb_units,$(run))))

# The Makefile makes these rules once every fragment has added its runs and parts, because the
# fragments of the measured targets are read after this one.
define top_tb_late_rules
top-tb-simulations: $(call top_tb_logs,$(call top_tb_sim_units,$(call top_tb_ordered,$(TOP_TB_RUNS) $(TOP_TB_TARGET_RUNS))))
test-top: $(call top_tb_logs,$(call top_tb_ordered,$(TOP_TB_RUNS)))
$(foreach run,$(TOP_TB_RUNS) $(TOP_TB_TARGET_RUNS),$(if $(TOP_TB_PARTS_$(call top_tb_test,$(run))),\
	$(if $(filter $(call top_tb_test,$(run)),$(TOP_TB_SHARED_FIRST)),\
	$(eval $(call top_tb_shared_join,$(run))),$(eval $(call top_tb_join,$(run))))))
endef
LATE_RULES += top_tb_late_rules

# A listed known issue excuses a run only when the test ran to its end (the harness prints its
# cycle count then, and an assertion, watchdog or budget ends it before) and none of its error
# lines came from the scoreboard, the bus checks or the solo-run comparison. Those errors are
# never known issues.
TOP_TB_HARD_ERRORS := simulation error|simulation finished|watchdog|cycle budget|never completed|never drained|did not drain|\
expected 0x|first wrong symbol|words wrong|payload changed|tvalid dropped|in reset|pslverr|wait states|read-back mismatch|\
model predicts|COMMIT_JOB|context start cannot|context ended before|previous context cannot|without a flush|padding|\
never enabled|DROP_COUNT|JOB_COUNT|samples unread|FIFO_LEVEL|decisions received|lock state [0-9]+, expected|probe sum|\
PROBE_SUM_HI|spread above|beat [0-9]+ \(data|first symbol|scoreboard errors|differ from its solo run|in its solo run|\
sent no beat
top_tb_excusable = grep -qE "^  [0-9]+ cycles in [0-9.]+ s, [0-9]+ errors$$" $(1) && ! grep -qE "^  error @[0-9]+: .*($(TOP_TB_HARD_ERRORS))" $(1)

# the logs are judged in the order of the runs, whatever order they ran in
test-top:
	@passed=0; failed=0; known=0; \
	for run in $(TOP_TB_RUNS); do \
		name=$${run%%:*}.$${run#*:}; log=$(TOP_TB_LOGS)/$$name.log; \
		grep -v -E "^[0-9]+ passed, [0-9]+ failed$$" $$log; \
		if grep -q "^PASS " $$log && ! grep -q "^FAIL " $$log; then passed=$$((passed + 1)); \
		elif grep -q "^top.$$name " $(KNOWN_ISSUES) && $(call top_tb_excusable,$$log); then known=$$((known + 1)); \
			echo "FAIL $$name (known issue: $$(grep "^top.$$name " $(KNOWN_ISSUES) | cut -d' ' -f2-))"; \
		else failed=$$((failed + 1)); \
			grep -q "^top.$$name " $(KNOWN_ISSUES) && echo "FAIL $$name (listed, but failed beyond its known issue)"; true; fi; \
	done; \
	echo "$$known known issues failed"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

FORCE:
