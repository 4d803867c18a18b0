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
