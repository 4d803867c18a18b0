FLOW_HOME ?= /opt/orfs/flow
SYN_CORES ?= 3
UNIT ?= pg_front_end
PNR_UNITS ?= pg_cpm_demod

# the coherent build is timed, so COHERENT is set wherever a unit has it
unit_params = $(shell grep -qE 'parameter\s+(bit\s+)?COHERENT\b' rtl/$(1).sv 2>/dev/null && echo COHERENT 1)

# flow call: work folder, design, targets and extra settings
orfs = $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(1) NUM_CORES=$(SYN_CORES) DESIGN_NAME=$(2) VERILOG_TOP_PARAMS="$(call unit_params,$(2))" $(3)

# synthesis, then setup timing at WC on the flow's own load of 1_synth.odb
define synth_and_time
	@mkdir -p $(1)
	rm -f $(1)/timing_summary.txt $(1)/timing_paths.rpt
	$(call orfs,$(1),$(2),synth)
	$(call orfs,$(1),$(2),run RUN_SCRIPT=$(abspath syn/report_timing.tcl) \
		RUN_LOG_NAME_STEM=synth_timing TIMING_SUMMARY=$(1)/timing_summary.txt)
	@awk -f syn/timing_summary.awk $(1)/timing_summary.txt
endef

.PHONY: synth synth-unit pnr

synth:
	$(call synth_and_time,$(abspath build/syn),pg_cpm_demod)

synth-unit:
	$(call synth_and_time,$(abspath build/syn-$(UNIT)),$(UNIT))

pnr:
	@$(foreach unit,$(PNR_UNITS),mkdir -p build/pnr-$(unit) && \
		$(call orfs,$(abspath build/pnr-$(unit)),$(unit),) && ) true
