CXX ?= g++
SIGNAL_BUILD := build/signal
SIGNAL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
SIGNAL_SOURCES := dv/tests/signal/test_signal.cpp dv/tb/cpm_modulator.cpp dv/model/pg_float_model.cpp
SIGNAL_HEADERS := dv/tb/cpm_modulator.h dv/model/pg_float_model.h
KNOWN_ISSUES ?= dv/known_issues.txt

.PHONY: unit-signal

$(SIGNAL_BUILD)/test_signal: $(SIGNAL_SOURCES) $(SIGNAL_HEADERS)
	@mkdir -p $(SIGNAL_BUILD)
	$(CXX) $(SIGNAL_CXXFLAGS) -Idv/tb -Idv/model -o $@ $(SIGNAL_SOURCES)

unit-signal: $(SIGNAL_BUILD)/test_signal
	$(SIGNAL_BUILD)/test_signal dv/tests/cases $(KNOWN_ISSUES)

.PHONY: signal-refine-stays

$(SIGNAL_BUILD)/refine_stays: dv/tests/signal/refine_stays.cpp dv/tb/cpm_modulator.cpp dv/model/pg_float_model.cpp $(SIGNAL_HEADERS)
	@mkdir -p $(SIGNAL_BUILD)
	$(CXX) $(SIGNAL_CXXFLAGS) -Idv/tb -Idv/model -o $@ dv/tests/signal/refine_stays.cpp dv/tb/cpm_modulator.cpp dv/model/pg_float_model.cpp

# Longest stays in states 3 and 1 of the runs that lock on the tuning seeds, with the refinement limit
# off. The modes with a window of 1,792 or 4,096 symbols also run for 20 windows, because six windows
# leave room for stays of only four.
signal-refine-stays: $(SIGNAL_BUILD)/refine_stays
	$(SIGNAL_BUILD)/refine_stays dv/tests/cases coherent
	$(SIGNAL_BUILD)/refine_stays dv/tests/cases noncoherent
	$(SIGNAL_BUILD)/refine_stays dv/tests/cases coherent 3rc_h12 20
	$(SIGNAL_BUILD)/refine_stays dv/tests/cases noncoherent 2rc_h14 20
	$(SIGNAL_BUILD)/refine_stays dv/tests/cases noncoherent 3rc_h12 20

.PHONY: signal-lock-rules

$(SIGNAL_BUILD)/lock_rules: dv/tests/signal/lock_rules.cpp dv/tb/cpm_modulator.cpp dv/model/pg_float_model.cpp $(SIGNAL_HEADERS)
	@mkdir -p $(SIGNAL_BUILD)
	$(CXX) $(SIGNAL_CXXFLAGS) -Idv/tb -Idv/model -o $@ dv/tests/signal/lock_rules.cpp dv/tb/cpm_modulator.cpp dv/model/pg_float_model.cpp

# Floor and loss runs in the double-precision model on tuning seeds, each run without the rules
# (--before) and with the loop file's settings. About 18 minutes on one core.
LOCK_RULES := $(SIGNAL_BUILD)/lock_rules
LOCK_RULES_CASES := --cases dv/tests/cases

signal-lock-rules: $(LOCK_RULES)
	for rules in --before ""; do \
		for build in "" --noncoherent; do \
			$(LOCK_RULES) falselock $(LOCK_RULES_CASES) $$build $$rules --seeds 9320 --count 160 || exit 1; \
			$(LOCK_RULES) noise $(LOCK_RULES_CASES) $$build $$rules --seeds 9520 --count 4 --symbols 200000 \
				--levels 0,2,10,12,20 || exit 1; \
			for mode in gmsk 2rc_h14 3rc_h12; do for esn0 in 10 12; do \
				$(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode $$mode $$build $$rules --esn0 $$esn0 --seeds 9800 \
					--count 40 || exit 1; \
			done; done; \
			$(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode 2rc_h14 $$build $$rules --esn0 10 --seeds 9800 --count 40 \
				--step 0.1 || exit 1; \
			for esn0 in 10 12 20; do for offset in 0 1e-3 3e-3 1e-2 3e-2 0.1; do \
				$(LOCK_RULES) acquire $(LOCK_RULES_CASES) $$build $$rules --esn0 $$esn0 --step $$offset --seeds 9700 \
					--count 80 || exit 1; \
			done; done; \
		done; \
	done
