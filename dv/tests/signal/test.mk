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

# counts the runs whose first loss after the step comes within the bound of the summary line
STEP_COUNT = awk -v label="$(1)" \
	'/step in tracking/ { match($$0, /loss -?[0-9]+ jobs/); loss[++runs] = substr($$0, RSTART + 5, RLENGTH - 10) + 0 } \
	/^hold/ { print; match($$0, /bound [0-9]+/); bound = substr($$0, RSTART + 6, RLENGTH - 6) + 0 } \
	END { for (k = 1; k <= runs; ++k) within += loss[k] >= 0 && loss[k] <= bound; \
		printf "%s: %d of %d runs in tracking at the step reported within %d jobs\n", label, within, runs, bound }'

signal-lock-rules: $(LOCK_RULES)
	set -o pipefail; for rules in --before ""; do \
		for build in "" --noncoherent; do \
			$(LOCK_RULES) falselock $(LOCK_RULES_CASES) $$build $$rules --seeds 9320 --count 160 || exit 1; \
			$(LOCK_RULES) noise $(LOCK_RULES_CASES) $$build $$rules --seeds 9520 --count 4 --symbols 200000 \
				--levels 0,2,10,12,20 || exit 1; \
			for mode in gmsk 2rc_h14 3rc_h12; do for esn0 in 10 12; do \
				$(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode $$mode $$build $$rules --esn0 $$esn0 --seeds 9800 \
					--count 40 || exit 1; \
			done; done; \
			$(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode 2rc_h14 $$build $$rules --esn0 10 --seeds 9800 --count 40 \
				--step 0.1 --verbose | $(call STEP_COUNT,2rc_h14 $$build $$rules step 0.1) || exit 1; \
			for esn0 in 10 12 20; do for offset in 0 1e-3 3e-3 1e-2 3e-2 0.1; do \
				$(LOCK_RULES) acquire $(LOCK_RULES_CASES) $$build $$rules --esn0 $$esn0 --step $$offset --seeds 9700 \
					--count 80 || exit 1; \
			done; done; \
		done; \
	done

# Tuning runs of the double-precision model that the figure runs above leave out, each on the tuning
# seeds of the datapath specification.
.PHONY: signal-tuning-steps signal-tuning-rules signal-tuning-3rc

GMSK_STEPS := 0.001 0.002 0.003 0.004 0.005 0.01 0.02 0.05 0.15 0.25 0.3 0.4 0.45 0.5 0.75 1.0

# carrier frequency steps in coherent GMSK tracking at 10 dB, 20 runs at each step, about 2 minutes
signal-tuning-steps: $(LOCK_RULES)
	set -o pipefail; for step in $(GMSK_STEPS); do \
		$(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode gmsk --esn0 10 --seeds 9800 --count 20 --step $$step --verbose \
			| $(call STEP_COUNT,gmsk step $$step) || exit 1; \
	done

# Other floors and floor runs under the false-lock conditions, and noncoherent 2RC with a loss run of
# two windows. About 6 minutes.
signal-tuning-rules: $(LOCK_RULES)
	for floor in "--floor -80" "--floor -100" "--floor -80 --floor-windows 2" "--floor -90 --floor-windows 2"; do \
		$(LOCK_RULES) falselock $(LOCK_RULES_CASES) --noncoherent $$floor --seeds 9320 --count 160 || exit 1; \
	done
	for esn0 in 10 12; do \
		$(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode 2rc_h14 --noncoherent --loss-windows 2 --esn0 $$esn0 \
			--seeds 9800 --count 40 || exit 1; \
	done
	set -o pipefail; $(LOCK_RULES) hold $(LOCK_RULES_CASES) --mode 2rc_h14 --noncoherent --loss-windows 2 --esn0 10 \
		--seeds 9800 --count 40 --step 0.1 --verbose | $(call STEP_COUNT,2rc_h14 noncoherent step 0.1)

# 3RC acquisition from a carrier offset in both builds, and noise-only runs that must never lock. About
# 11 minutes.
signal-tuning-3rc: $(LOCK_RULES)
	for build in "" --noncoherent; do for esn0 in 20 12; do for offset in 0 1e-3 3e-3 1e-2 2e-2 3e-2; do \
		$(LOCK_RULES) acquire $(LOCK_RULES_CASES) $$build --esn0 $$esn0 --step $$offset --seeds 9700 \
			--count 80 || exit 1; \
	done; done; done
	$(LOCK_RULES) acquire $(LOCK_RULES_CASES) --esn0 10 --step 1e-3 --seeds 9700 --count 80
	$(LOCK_RULES) noise $(LOCK_RULES_CASES) --seeds 9500 --count 5 --symbols 200000 --levels 0,10,12,20
	$(LOCK_RULES) noise $(LOCK_RULES_CASES) --noncoherent --seeds 9500 --count 10 --symbols 200000 \
		--levels 0,10,12,20
