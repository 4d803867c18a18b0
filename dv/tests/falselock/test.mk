CXX ?= g++

FALSELOCK_DIR := build/falselock
FALSELOCK_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/tb -Idv/model
FALSELOCK_SOURCES := dv/tests/falselock/false_lock.cpp dv/tb/cpm_modulator.cpp dv/model/pg_model.cpp
FALSELOCK_HEADERS := dv/tb/cpm_modulator.h dv/model/pg_model.h
FALSELOCK_CASES := dv/tests/cases
FALSELOCK_SEED ?= 1

.PHONY: target-false-lock falselock-probe

$(FALSELOCK_DIR)/false_lock: $(FALSELOCK_SOURCES) $(FALSELOCK_HEADERS)
	@mkdir -p $(FALSELOCK_DIR)
	$(CXX) $(FALSELOCK_CXXFLAGS) -o $@ $(FALSELOCK_SOURCES)

target-false-lock: $(FALSELOCK_DIR)/false_lock
	$(FALSELOCK_DIR)/false_lock --cases $(FALSELOCK_CASES)

# own copy of the coherent harness, so a test-top build running at the same time is not disturbed
$(FALSELOCK_DIR)/top/coherent/Vtb_top: FORCE
	@$(MAKE) --no-print-directory -f dv/tb/test.mk $@ TOP_TB_DIR=$(FALSELOCK_DIR)/top JOBS=$(JOBS)

falselock-probe: $(FALSELOCK_DIR)/top/coherent/Vtb_top
	$(FALSELOCK_DIR)/top/coherent/Vtb_top probe_false_crossing --seed $(FALSELOCK_SEED)

.PHONY: FORCE
FORCE:
