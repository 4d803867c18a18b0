VERILATOR ?= verilator
CXX ?= g++

TARGETS_DIR := build/targets
TARGETS_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/tb -Idv/model
TARGETS_MODELS := dv/tb/cpm_modulator.cpp dv/model/pg_model.cpp dv/model/pg_float_model.cpp
TARGETS_HEADERS := dv/tb/cpm_modulator.h dv/model/pg_model.h dv/model/pg_float_model.h
TARGETS_CASES := dv/tests/cases
TARGETS_SEED ?= 1
# the top-level harness of test-top, built once for every target
TARGETS_TOP := $(TOP_TB_DIR)/coherent/Vtb_top

.PHONY: target-detection-loss target-scurves

$(TARGETS_DIR)/detection_loss: dv/tests/targets/detection_loss.cpp $(TARGETS_MODELS) $(TARGETS_HEADERS)
	@mkdir -p $(TARGETS_DIR)
	$(CXX) $(TARGETS_CXXFLAGS) -o $@ dv/tests/targets/detection_loss.cpp $(TARGETS_MODELS)

$(TARGETS_DIR)/scurves: dv/tests/targets/scurves.cpp $(TARGETS_MODELS) $(TARGETS_HEADERS)
	@mkdir -p $(TARGETS_DIR)
	$(CXX) $(TARGETS_CXXFLAGS) -o $@ dv/tests/targets/scurves.cpp $(TARGETS_MODELS)

# a failed top-level run still leaves its log, and the comparison then fails on the missing verdict
target-detection-loss: $(TARGETS_DIR)/detection_loss $(TARGETS_TOP)
	@mkdir -p $(TARGETS_DIR)/logs
	-$(TARGETS_TOP) detect_segment --seed $(TARGETS_SEED) > $(TARGETS_DIR)/logs/detect_segment.log 2>&1
	@cat $(TARGETS_DIR)/logs/detect_segment.log
	$(TARGETS_DIR)/detection_loss --cases $(TARGETS_CASES) --segment $(TARGETS_DIR)/logs/detect_segment.log

target-scurves: $(TARGETS_DIR)/scurves $(TARGETS_TOP)
	@mkdir -p $(TARGETS_DIR)/logs
	@rm -f $(TARGETS_DIR)/logs/scurve_*.log
	@for test in scurve_ted scurve_ped scurve_fdd; do \
		$(TARGETS_TOP) $$test --seed $(TARGETS_SEED) > $(TARGETS_DIR)/logs/$$test.log 2>&1 & \
	done; wait
	@cat $(TARGETS_DIR)/logs/scurve_ted.log $(TARGETS_DIR)/logs/scurve_ped.log $(TARGETS_DIR)/logs/scurve_fdd.log \
		> $(TARGETS_DIR)/logs/scurves.log
	$(TARGETS_DIR)/scurves --cases $(TARGETS_CASES) $(TARGETS_DIR)/logs/scurves.log
