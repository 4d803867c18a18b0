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
