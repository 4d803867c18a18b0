SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := help

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys
PYTHON ?= python3
CXX ?= g++
ifndef JOBS
JOBS := $(shell awk -v cores=$$(nproc) '/^MemAvailable:/ { jobs = int($$2 / 2500000); \
	print (jobs < 1 ? 1 : (jobs > cores ? cores : jobs)) }' /proc/meminfo)
endif
# compile jobs of one Verilator build, which runs beside other targets
BUILD_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
export TMPDIR := /tmp

# unit bench builds
UNIT_OPT := -MAKEFLAGS "OPT_FAST=-O1" --output-groups 0

# Verilator's compiles go through ccache when it is installed. A mutant copy is placed under
# build/mutants and keeps this cache, and the base directory makes its paths match the tree's.
# Without the sloppiness setting ccache would not cache a compile that uses a precompiled header.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros
endif

RTL_F := rtl/pg_rtl.f
SIM_F := rtl/pg_sim.f
TOP := pg_cpm_demod
MACROS := fakeram7_256x256 fakeregfile_64x64
MACRO_MODELS := $(addprefix rtl/macros/,$(addsuffix .sv,$(MACROS)))
BUILDS := coherent noncoherent
coherent_PARAM := 1
noncoherent_PARAM := 0

UNIT_TESTS := unit-ingress unit-egress unit-scheduler unit-apb-regs \
	unit-front-end unit-mf-bank unit-viterbi unit-loops unit-flow
MODEL_TESTS := unit-model unit-signal
TARGET_TESTS := target-detection-loss target-scurves target-false-lock
FORMAL_TARGETS := formal-scheduler formal-viterbi

# every test, proof and flow fragment adds its own targets
-include $(sort $(wildcard dv/unit/*/test.mk dv/tb/test.mk dv/tests/*/test.mk dv/formal/*/test.mk dv/gate/*.mk))
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
-include syn/syn.mk

# rules over every top-level run, once all fragments have added theirs
$(foreach rules,$(LATE_RULES),$(eval $(value $(rules))))

# With TIMES=file every recipe line adds its target, CPU and wall seconds to the file. A mutant
# copy has no .ci folder and inherits TIMES, so it runs untimed inside its parent's timed line.
ifneq ($(and $(TIMES),$(wildcard .ci/time_recipe)),)
SHELL := $(CURDIR)/.ci/time_recipe
export RECIPE_TIMES ?= $(abspath $(TIMES))
export RECIPE_TARGET = $@
endif

.PHONY: help lint elab test formal coverage coefficients sine-table \
	lint-format $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) \
	port-paths port-paths-blocks $(addprefix port-paths-,$(BUILDS))

help:
	@echo "targets: lint elab test formal coverage mutants synth pnr coefficients sine-table"

lint: lint-format $(addprefix lint-,$(BUILDS)) port-paths

# every RTL file as the formatter writes it, with its default style
lint-format: | build
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint-format: FAIL, $(VERIBLE_FORMAT) is not on PATH"; exit 1; }
	@failed=0; for file in rtl/*.sv; do \
		$(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "lint-format: $$file differs from its formatted text"; failed=1; }; \
	done; test $$failed -eq 0 && echo "lint-format: $$(ls rtl/*.sv | wc -l) files formatted"

$(addprefix lint-,$(BUILDS)): lint-%: | build
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GCOHERENT=$($*_PARAM) \
		rtl/lint/waivers.vlt -f $(SIM_F) 2>&1 | tee build/lint-$*.log
	$(SLANG) --top $(TOP) -G COHERENT=$($*_PARAM) -f $(RTL_F) $(MACRO_MODELS) 2>&1 \
		| tee build/slang-$*.log
	@grep -q "Build succeeded: 0 errors, 0 warnings" build/slang-$*.log

# input-to-output paths of the units and layout blocks
port-paths: $(addprefix port-paths-,$(BUILDS))

# The block parameters in syn/syn.mk depend on BUILD, so a second make prints them for each build.
$(addprefix port-paths-,$(BUILDS)): port-paths-%: | build
	@mkdir -p build/port-paths/$*
	@$(MAKE) -s --no-print-directory BUILD=$* port-paths-blocks > build/port-paths/$*/blocks.txt
	$(PYTHON) scripts/port_paths.py --build $* --coherent $($*_PARAM) --top $(TOP) \
		--blocks build/port-paths/$*/blocks.txt --rtl-list $(RTL_F) --macros $(MACRO_MODELS) \
		--work build/port-paths/$* --yosys $(YOSYS) 2>&1 | tee build/port-paths/$*.log

port-paths-blocks:
	@$(foreach block,$(pnr_units_$(BUILD)),echo "$(block) $(call pnr_top,$(block)) $(call pnr_params,$(block))";)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p build/elab-$*
	$(YOSYS) -q -l build/elab-$*/yosys.log -p "read_slang --top $(TOP) -G COHERENT=$($*_PARAM) \
		-f $(RTL_F) $(MACRO_MODELS) $(addprefix --blackboxed-module ,$(MACROS)); \
		tcl syn/elab_check.tcl"
	@grep -q "Found and reported 0 problems" build/elab-$*/yosys.log

# the top-level simulations are the longest chain, so they are started first
test: top-tb-simulations test-top $(TARGET_TESTS) $(UNIT_TESTS) $(MODEL_TESTS)

formal: $(FORMAL_TARGETS)

coefficients:
	$(PYTHON) scripts/gen_coefficients.py --out dv/tests/cases

sine-table:
	$(PYTHON) scripts/gen_sine_table.py --out rtl/pg_sine_table.sv

build:
	@mkdir -p build
