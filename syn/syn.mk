FLOW_HOME ?= /opt/orfs/flow
SYN_CORES ?= 3
UNIT ?= pg_front_end
BUILD ?= coherent

# the coherent build is timed unless BUILD says otherwise, so COHERENT is set
# wherever a unit has it
syn_coherent_coherent := 1
syn_coherent_noncoherent := 0
ifeq ($(syn_coherent_$(BUILD)),)
$(error BUILD must be coherent or noncoherent)
endif
unit_params = $(shell grep -qE 'parameter\s+(bit\s+)?COHERENT\b' rtl/$(1).sv 2>/dev/null \
	&& echo COHERENT $(syn_coherent_$(BUILD)))

# flow call: work folder, design, parameters, targets and extra settings
# The flow makefile writes some constraint files as a side effect of another
# step and has no rule for them, so it is run serially to keep a parallel make
# from asking for them too early.
orfs = $(MAKE) -j1 -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(1) NUM_CORES=$(SYN_CORES) DESIGN_NAME=$(2) VERILOG_TOP_PARAMS="$(3)" $(4)

# synthesis, then setup timing at WC on the flow's own load of 1_synth.odb
define synth_and_time
	@mkdir -p $(1)
	rm -f $(1)/timing_summary.txt $(1)/timing_paths.rpt
	$(call orfs,$(1),$(2),$(call unit_params,$(2)),synth)
	$(call orfs,$(1),$(2),$(call unit_params,$(2)),run RUN_SCRIPT=$(abspath syn/report_timing.tcl) \
		RUN_LOG_NAME_STEM=synth_timing TIMING_SUMMARY=$(1)/timing_summary.txt)
	@awk -f syn/timing_summary.awk $(1)/timing_summary.txt
endef

syn_suffix := $(if $(filter noncoherent,$(BUILD)),-noncoherent,)

.PHONY: synth synth-unit pnr pnr-report

synth:
	$(call synth_and_time,$(abspath build/syn$(syn_suffix)),pg_cpm_demod)

synth-unit:
	$(call synth_and_time,$(abspath build/syn$(syn_suffix)-$(UNIT)),$(UNIT))

# a layout block at the top and parameters of its layout
BLOCK ?= pg_scheduler
block_syn_dir = $(abspath build/syn-$(BUILD)-block-$(BLOCK))
block_orfs = $(call orfs,$(block_syn_dir),$(call pnr_top,$(BLOCK)),$(call pnr_params,$(BLOCK)),$(1) DESIGN_NICKNAME=$(BLOCK))

.PHONY: synth-block
synth-block:
	@mkdir -p $(block_syn_dir)
	rm -f $(block_syn_dir)/timing_summary.txt $(block_syn_dir)/timing_paths.rpt
	$(call block_orfs,synth)
	$(call block_orfs,run RUN_SCRIPT=$(abspath syn/report_timing.tcl) RUN_LOG_NAME_STEM=synth_timing \
		TIMING_SUMMARY=$(block_syn_dir)/timing_summary.txt)
	@awk -f syn/timing_summary.awk $(block_syn_dir)/timing_summary.txt

# Layout blocks. Units up to about 35,000 cells go through whole. The larger
# units go through their repeated sub-blocks, and a sub-block with a size
# parameter also at a reduced size. A block is a module name, or a name given
# its own top and parameters below. Cell counts are from make synth-unit.
#   pg_scheduler, pg_egress                  whole (16,341 and 28,407 cells)
#   pg_ingress (58,664)                      pg_sample_fifo, pg_ingress_write_queue,
#                                            and pg_ingress at eight channels and
#                                            four write-queue words (26,938)
#   pg_bmu (78,185)                          pg_bmu_project, one of four, and
#                                            pg_bmu at one branch end, two
#                                            projections and one channel and
#                                            profile of configuration (19,151)
#   pg_viterbi (53,772)                      pg_vit_acs, pg_vit_best, and pg_viterbi
#                                            at two ending states a cycle (eight
#                                            states) and two channels and profiles
#                                            of configuration (22,580)
#   pg_error_detectors (120,170)             pg_det_project, one of ten,
#                                            pg_det_queue whole, and
#                                            pg_det_lock_stats at two of its four
#                                            projections (25,193; 34,185 whole)
#   pg_loop_filters (108,666)                pg_loop_gain, one of four, and
#                                            pg_lock_monitor (49,246) at four
#                                            channels (20,838)
#   pg_apb_regs (174,893)                    pg_apb_channel, one of sixteen, and
#                                            pg_admission whole (22,438)
#   pg_front_end (119,055)                   pg_nco_derotator at two of its four
#                                            lanes (about 45,000 cells at four),
#                                            pg_farrow (55,108) at two outputs,
#                                            a 7-sample line, two history rows
#                                            and two job slots (26,853)
#   pg_mf_bank (about 380,000)               pg_mf_line_ram, one of its four line
#                                            banks (21,384), and one pg_mf_lane
#                                            (89,881) at 6 taps (27,078)
#   pg_apb_regs                              also pg_profile_store (58,913) at
#                                            two profiles (27,404), and pg_apb_regs
#                                            at two channels and one profile
#                                            (35,394)
# The lanes of pg_nco_derotator are identical, and only its group count and
# sample select change with them. A reduced pg_farrow keeps its interpolation
# pipeline at full width, and a reduced pg_mf_lane keeps its eight stages.
pnr_units_coherent := pg_scheduler pg_egress pg_sample_fifo pg_bmu_project pg_vit_best pg_det_project \
	pg_vit_acs pg_ingress_write_queue pg_det_queue pg_loop_gain pg_lock_monitor_reduced \
	pg_apb_channel pg_admission pg_nco_derotator_2lane pg_mf_line_ram pg_det_lock_stats \
	pg_farrow_reduced pg_mf_lane_6tap pg_profile_store_2profile pg_bmu_reduced \
	pg_viterbi_reduced pg_apb_regs_reduced pg_ingress_reduced

# The noncoherent build lays out only the blocks whose logic differs from the
# coherent build, and its own phase reference (about 105,000 cells at four
# branch ends) at one branch end.
pnr_units_noncoherent := pg_vit_reference_1end pg_vit_best pg_vit_acs pg_viterbi_reduced \
	pg_bmu_reduced pg_det_lock_stats pg_lock_monitor_reduced pg_apb_regs_reduced
PNR_UNITS ?= $(pnr_units_$(BUILD))

pg_det_queue_params := WIDTH 486 DEPTH 8
pg_nco_derotator_2lane_top := pg_nco_derotator
pg_nco_derotator_2lane_params := LANES 2 GROUP_W 3
pg_mf_line_ram_top := pg_ram_1r1w
pg_mf_line_ram_params := WIDTH 64 DEPTH 64
pg_det_lock_stats_params = $(call unit_params,pg_det_lock_stats) Y_W 19 SUM_W 22 PROJECTIONS 2
pg_farrow_reduced_top := pg_farrow
pg_farrow_reduced_params := OUTPUTS 2 READ_SAMPLES 4 JOB_SAMPLES 3 LANES 2 GROUP_W 1 \
	WINDOW_W 2 COUNT_W 2 CHANNELS 2 JOB_SLOTS 2
pg_mf_lane_6tap_top := pg_mf_lane
pg_mf_lane_6tap_params := TAP_COUNT 6
pg_profile_store_2profile_top := pg_profile_store
pg_profile_store_2profile_params := PROFILE_COUNT 2
pg_bmu_reduced_top := pg_bmu
pg_bmu_reduced_params = $(call unit_params,pg_bmu) ENDS 1 PROJECTIONS 2 CONFIG_CHANNELS 1 \
	CONFIG_PROFILES 1
pg_viterbi_reduced_top := pg_viterbi
pg_viterbi_reduced_params = $(call unit_params,pg_viterbi) ENDS 2 CONFIG_CHANNELS 2 \
	CONFIG_PROFILES 2
pg_apb_regs_reduced_top := pg_apb_regs
pg_apb_regs_reduced_params = $(call unit_params,pg_apb_regs) CHANNELS 2 PROFILE_COUNT 1
pg_ingress_reduced_top := pg_ingress
pg_ingress_reduced_params := CHANNELS 8 QUEUE_WORDS 4
pg_lock_monitor_reduced_top := pg_lock_monitor
pg_lock_monitor_reduced_params = $(call unit_params,pg_lock_monitor) CHANNELS 4
pg_vit_reference_1end_top := pg_vit_reference
# pg_viterbi sets the payloads of its add-compare-select and best-state blocks
# from the build, and the coherent widths are their defaults
pg_vit_acs_params := $(if $(filter noncoherent,$(BUILD)),BRANCH_PAYLOAD_W 32 STATE_PAYLOAD_W 64)
pg_vit_best_params := $(if $(filter noncoherent,$(BUILD)),PAYLOAD_W 40 TAG_W 3)
pg_vit_reference_1end_params := ENDS 1

pnr_top = $(if $($(1)_top),$($(1)_top),$(1))
pnr_params = $(if $($(1)_params),$($(1)_params),$(call unit_params,$(call pnr_top,$(1))))
pnr_dir = $(abspath build/pnr-$(BUILD)/$(1))
PNR_CORES ?= 2

# Each block runs the whole flow in its own folder, then both corners are timed
# on the routed and extracted design.
define pnr_block
.PHONY: pnr-$(1)
pnr-$(1):
	@mkdir -p $(call pnr_dir,$(1))
	$(call orfs,$(call pnr_dir,$(1)),$(call pnr_top,$(1)),$(call pnr_params,$(1)),finish \
		DESIGN_NICKNAME=$(1) NUM_CORES=$(PNR_CORES)) > $(call pnr_dir,$(1))/flow.log 2>&1 \
		|| { tail -20 $(call pnr_dir,$(1))/flow.log; exit 1; }
	$(call orfs,$(call pnr_dir,$(1)),$(call pnr_top,$(1)),$(call pnr_params,$(1)),run \
		DESIGN_NICKNAME=$(1) NUM_CORES=$(PNR_CORES) RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=7_signoff_timing \
		SIGNOFF_SUMMARY=$(call pnr_dir,$(1))/signoff_timing.txt) > /dev/null
endef
$(foreach block,$(PNR_UNITS),$(eval $(call pnr_block,$(block))))

# a block that fails its flow still gets its line in the report
PNR_JOBS ?= 2

pnr:
	-$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) pnr-report

pnr-report:
	python3 scripts/pnr_report.py --build build/pnr-$(BUILD) $(PNR_UNITS)
