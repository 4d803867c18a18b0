VERILATOR ?= verilator
CXX ?= g++

TARGETS_DIR := build/targets
TARGETS_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/tb -Idv/model
TARGETS_MODELS := dv/tb/cpm_modulator.cpp dv/model/pg_model.cpp dv/model/pg_float_model.cpp
TARGETS_HEADERS := dv/tb/cpm_modulator.h dv/model/pg_model.h dv/model/pg_float_model.h
TARGETS_CASES := dv/tests/cases
# the noncoherent build forms no PED error, so of its PED sweeps only the GMSK one runs, which reads zero
TARGETS_SCURVE_RUNS_noncoherent := scurve_ted scurve_ped scurve_fdd scurve_monitor scurve_2rc_ted scurve_2rc_fdd \
	scurve_2rc_monitor scurve_3rc_ted scurve_3rc_fdd scurve_3rc_monitor
TARGETS_SCURVE_RUNS_coherent := $(TARGETS_SCURVE_RUNS_noncoherent) scurve_2rc_ped scurve_3rc_ped scurve_3rc_false
TARGETS_SCURVE_LOGS := $(foreach build,coherent noncoherent,\
	$(addprefix $(TOP_TB_LOGS)/$(build).,$(addsuffix .log,$(TARGETS_SCURVE_RUNS_$(build)))))
# the model sweep of the detection-loss target waits for the segment and runs for minutes
TOP_TB_FIRST += detect_segment

.PHONY: target-detection-loss target-scurves

$(TARGETS_DIR)/detection_loss: dv/tests/targets/detection_loss.cpp $(TARGETS_MODELS) $(TARGETS_HEADERS)
	@mkdir -p $(TARGETS_DIR)
	$(CXX) $(TARGETS_CXXFLAGS) -o $@ dv/tests/targets/detection_loss.cpp $(TARGETS_MODELS)

$(TARGETS_DIR)/scurves: dv/tests/targets/scurves.cpp $(TARGETS_MODELS) $(TARGETS_HEADERS)
	@mkdir -p $(TARGETS_DIR)
	$(CXX) $(TARGETS_CXXFLAGS) -o $@ dv/tests/targets/scurves.cpp $(TARGETS_MODELS)

# The segment and the probe runs are test-top's own, so they run once for both. A failed run still
# leaves its log, and the comparison then fails on the missing verdict.
target-detection-loss: $(TARGETS_DIR)/detection_loss $(TOP_TB_LOGS)/coherent.detect_segment.log
	@cat $(TOP_TB_LOGS)/coherent.detect_segment.log
	$(TARGETS_DIR)/detection_loss --cases $(TARGETS_CASES) --segment $(TOP_TB_LOGS)/coherent.detect_segment.log

target-scurves: $(TARGETS_DIR)/scurves $(TARGETS_SCURVE_LOGS)
	@mkdir -p $(TARGETS_DIR)/logs
	@cat $(TARGETS_SCURVE_LOGS) > $(TARGETS_DIR)/logs/scurves.log
	$(TARGETS_DIR)/scurves --cases $(TARGETS_CASES) $(TARGETS_DIR)/logs/scurves.log
