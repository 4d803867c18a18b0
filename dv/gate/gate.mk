IVERILOG ?= iverilog
VVP ?= vvp
GATE_TIME ?= /usr/bin/time
FLOW_HOME ?= /opt/orfs/flow

GATE_DIR := build/gate

# GATE_MIXED=1 runs the top RTL with the units named in GATE_MIXED_UNITS replaced by their own netlists
# from make synth-unit, for use before a full-size netlist exists
GATE_UNIT_DIR ?= build
GATE_MIXED_UNITS ?= pg_apb_regs pg_ingress pg_scheduler pg_front_end pg_mf_bank pg_bmu pg_viterbi \
	pg_error_detectors pg_loop_filters pg_egress
GATE_MIXED_TOP := $(GATE_DIR)/mixed/pg_cpm_demod_mixed.v
GATE_MIXED_NETLIST = $(GATE_MIXED_TOP) \
	$(foreach unit,$(GATE_MIXED_UNITS),$(GATE_UNIT_DIR)/syn-$(unit)/results/asap7/$(unit)/base/1_2_yosys.v)
ifeq ($(GATE_MIXED),1)
GATE_NETLIST ?= $(GATE_MIXED_NETLIST)
else
GATE_NETLIST ?= build/syn/results/asap7/pg_cpm_demod/base/1_2_yosys.v
endif
GATE_WORK ?= $(GATE_DIR)/$(basename $(notdir $(firstword $(GATE_NETLIST))))
GATE_LABEL = $(firstword $(GATE_NETLIST))$(if $(word 2,$(GATE_NETLIST)), with $(words $(wordlist 2,999,$(GATE_NETLIST))) unit netlists)
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v)
GATE_MACROS := rtl/macros/fakeram7_256x256.sv rtl/macros/fakeregfile_64x64.sv

GATE_RESET_CYCLES ?= 16
GATE_X_CYCLES ?= 2000
# The full netlist runs at about two cycles a second, so the bit-exact run is one
# channel of 140 symbols, the fewest that give three beats of 32 decisions.
GATE_CHANNELS ?= 0
GATE_SYMBOLS ?= 140
GATE_DRAIN ?= 300
GATE_SEED ?= 1

GATE_VECTORS := $(GATE_DIR)/gate_vectors
GATE_VECTOR_SOURCES := dv/gate/gate_vectors.cpp dv/model/pg_model.cpp dv/tb/cpm_modulator.cpp
GATE_RTL_NETLIST := $(GATE_DIR)/rtl/pg_cpm_demod_rtl.v

.PHONY: gate-x gate-sim gate-sim-verilator gate-cells gate-cells-check gate-rtl-netlist gate-mixed-netlist gate-inputs gate-force

# a netlist or cell file that is missing fails the check instead of skipping it
gate-inputs: $(filter $(GATE_DIR)/%,$(GATE_NETLIST))
	@for file in $(GATE_NETLIST); do \
		test -f $$file || { echo "gate: FAIL, netlist $$file is missing (run make synth or set GATE_NETLIST)"; exit 1; }; done
	@for file in $(GATE_MACROS); do \
		test -f $$file || { echo "gate: FAIL, macro model $$file is missing"; exit 1; }; done

# the compiled netlist is rebuilt when GATE_NETLIST names other files of the same name
$(GATE_WORK)/netlist.txt: gate-force | gate-inputs
	@mkdir -p $(@D)
	@echo "$(abspath $(GATE_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GATE_NETLIST))" > $@

# the sequential cell file gives "sorry: ifnone with an edge-sensitive path" for its timing paths,
# which Icarus drops together with every specify block, so those lines are filtered from the log
$(GATE_WORK)/sim.vvp: $(GATE_WORK)/netlist.txt $(GATE_NETLIST) dv/gate/tb_gate.sv $(GATE_MACROS)
	@for file in $(GATE_CELLS); do \
		test -f $$file || { echo "gate: FAIL, cell model $$file is missing"; exit 1; }; done
	@command -v $(IVERILOG) > /dev/null || { echo "gate: FAIL, $(IVERILOG) is not on PATH"; exit 1; }
	$(GATE_TIME) -f "compile: %e s wall, %M kB peak memory" -o $(GATE_WORK)/compile.time \
		$(IVERILOG) -g2012 -o $@.tmp -s tb_gate dv/gate/tb_gate.sv $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
		> $(GATE_WORK)/compile.log 2>&1 || { grep -v "sorry: ifnone" $(GATE_WORK)/compile.log | tail -30; \
		echo "gate: FAIL, Icarus could not compile $(GATE_LABEL)"; exit 1; }
	@grep -v "sorry: ifnone" $(GATE_WORK)/compile.log | head -20 || true
	@cat $(GATE_WORK)/compile.time
	mv $@.tmp $@

gate-x: $(GATE_WORK)/sim.vvp
	@$(GATE_TIME) -f "gate-x: %e s wall, %M kB peak memory" -o $(GATE_WORK)/gate-x.time \
		$(VVP) -n $(GATE_WORK)/sim.vvp +x_cycles=$(GATE_X_CYCLES) +reset_cycles=$(GATE_RESET_CYCLES) \
		> $(GATE_WORK)/gate-x.log 2>&1 || true; \
		cat $(GATE_WORK)/gate-x.log $(GATE_WORK)/gate-x.time; \
		if grep -q "^tb_gate: PASS" $(GATE_WORK)/gate-x.log && ! grep -q "^tb_gate: FAIL" $(GATE_WORK)/gate-x.log; then \
			echo "gate-x: PASS, $(GATE_LABEL) from X, $(GATE_RESET_CYCLES) reset cycles, control outputs known for $(GATE_X_CYCLES) cycles"; \
		else echo "gate-x: FAIL, $(GATE_LABEL)"; exit 1; fi

$(GATE_VECTORS): $(GATE_VECTOR_SOURCES) dv/model/pg_model.h dv/tb/cpm_modulator.h include/pg_cpm_regs.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/tb -Iinclude -o $@ $(GATE_VECTOR_SOURCES)

# stimulus and expected beats, then the testbench verdict and the compare, for one work folder
define gate_vectors_generate
@mkdir -p $(1)
@rm -f $(1)/stimulus.txt $(1)/expected.txt $(1)/seen.txt
@$(GATE_VECTORS) generate --stimulus $(1)/stimulus.txt --expected $(1)/expected.txt \
	--cases dv/tests/cases --channels $(GATE_CHANNELS) --symbols $(GATE_SYMBOLS) --drain $(GATE_DRAIN) \
	--seed $(GATE_SEED) || { echo "$(2): FAIL, no stimulus"; exit 1; }
endef

define gate_vectors_verdict
tb=0; grep -q "^tb_gate: PASS" $(1)/$(2).log && ! grep -q "^tb_gate: FAIL" $(1)/$(2).log || tb=1; \
compare=0; $(GATE_VECTORS) compare $(1)/expected.txt $(1)/seen.txt || compare=1; \
if [ $$tb -eq 0 ] && [ $$compare -eq 0 ]; then \
	echo "$(2): PASS, $(GATE_LABEL) bit-exact with the model on channels $(GATE_CHANNELS)"; \
else echo "$(2): FAIL, $(GATE_LABEL)"; exit 1; fi
endef

gate-sim: $(GATE_WORK)/sim.vvp $(GATE_VECTORS)
	$(call gate_vectors_generate,$(GATE_WORK),gate-sim)
	@$(GATE_TIME) -f "gate-sim: %e s wall, %M kB peak memory" -o $(GATE_WORK)/gate-sim.time \
		$(VVP) -n $(GATE_WORK)/sim.vvp +stimulus=$(GATE_WORK)/stimulus.txt +seen=$(GATE_WORK)/seen.txt \
		+reset_cycles=$(GATE_RESET_CYCLES) > $(GATE_WORK)/gate-sim.log 2>&1 || true; \
		cat $(GATE_WORK)/gate-sim.log $(GATE_WORK)/gate-sim.time; \
		$(call gate_vectors_verdict,$(GATE_WORK),gate-sim)

# The RTL elaborated by Yosys, for running the testbench in Icarus, which cannot read the RTL itself.
# A variable shift is mapped to multiplexers, because Yosys writes it as an indexed part-select whose
# index can be negative, which Verilator evaluates wrongly.
gate-rtl-netlist: $(GATE_RTL_NETLIST)

$(GATE_RTL_NETLIST): $(wildcard rtl/*.sv) $(GATE_MACROS) rtl/pg_rtl.f
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/yosys.log -p "read_slang --top $(TOP) -G COHERENT=1 -f rtl/pg_rtl.f $(GATE_MACROS) \
		--blackboxed-module fakeram7_256x256 --blackboxed-module fakeregfile_64x64; \
		hierarchy -top $(TOP); proc; bwmuxmap; techmap t:\$$shiftx; opt_clean; write_verilog -noattr $@"

# the units stay blackboxes here, and their parameters, fixed at unit synthesis, are stripped from the instances
gate-mixed-netlist: $(GATE_MIXED_TOP)

$(dir $(GATE_MIXED_TOP))units.txt: gate-force
	@mkdir -p $(@D)
	@echo "$(GATE_MIXED_UNITS)" | cmp -s - $@ || echo "$(GATE_MIXED_UNITS)" > $@

$(GATE_MIXED_TOP): $(wildcard rtl/*.sv) $(GATE_MACROS) rtl/pg_rtl.f $(dir $(GATE_MIXED_TOP))units.txt
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/yosys.log -p "read_slang --top $(TOP) -G COHERENT=1 -f rtl/pg_rtl.f $(GATE_MACROS) \
		--blackboxed-module fakeram7_256x256 --blackboxed-module fakeregfile_64x64 \
		$(addprefix --blackboxed-module ,$(GATE_MIXED_UNITS)); \
		hierarchy -top $(TOP); proc; bwmuxmap; techmap t:\$$shiftx; opt_clean; write_verilog -noattr $@.tmp"
	awk '/^  pg_[a-z_]+ #\($$/ { unit = $$1; skip = 1; next } \
		skip && /^  \) u_[a-z_]+ \($$/ { print "  " unit " " $$2 " ("; skip = 0; next } \
		!skip { print }' $@.tmp > $@
	rm $@.tmp

# functional cell models for Verilator, from the liberty files of the synthesis corner (WC)
GATE_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS = $(addprefix $(GATE_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_MODEL_DIR := $(GATE_DIR)/cells
GATE_MODELS := $(GATE_MODEL_DIR)/asap7_cells.v
# cells with no logic pins, which a layout netlist can hold
GATE_PHYSICAL_CELLS ?= TAPCELL% FILLER% DECAP%

gate-cells: $(GATE_MODELS)

# Yosys skips a cell whose output has no function (the clock gates, given as a statetable), and the
# skipped names are kept so that a netlist using one is refused with the reason. The purge removes
# the unused inverted state of each flop, which would otherwise double the state of the netlist.
$(GATE_MODELS): $(wildcard $(GATE_LIBS))
	@for file in $(GATE_LIBS); do \
		test -f $$file || { echo "gate: FAIL, liberty file $$file is missing"; exit 1; }; done
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/yosys.log -p "$(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
		opt_clean -purge; write_verilog -noattr $@.tmp"
	sed -n 's/^Ignoring cell \([^ ]*\) with missing function.*/\1/p' $(@D)/yosys.log | sort -u > $(@D)/no_function.txt
	sed -n 's/^module \([^(]*\)(.*/\1/p' $@.tmp | sort -u > $(@D)/defined.txt
	@echo "gate-cells: $$(wc -l < $(@D)/defined.txt) cell models, $$(wc -l < $(@D)/no_function.txt) cells without a function"
	mv $@.tmp $@

# The combinational models are proven equal to the behavioural models of the Icarus run. The flops and
# latches there are user-defined primitives, which Yosys cannot read, so they are compared in Icarus on
# random inputs instead.
GATE_CHECK_DIR := $(GATE_MODEL_DIR)/check

gate-cells-check: $(GATE_MODELS)
	@for file in $(GATE_CELLS); do \
		test -f $$file || { echo "gate-cells-check: FAIL, cell model $$file is missing"; exit 1; }; done
	@mkdir -p $(GATE_CHECK_DIR)
	sed -e '/^\s*specify/,/endspecify/d' -e '/^primitive/,/^endprimitive/d' $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) \
		> $(GATE_CHECK_DIR)/behavioural.v
	sed 's/_ASAP7_75t_R\b/&_liberty/' $(GATE_MODELS) > $(GATE_CHECK_DIR)/liberty.v
	sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(GATE_CHECK_DIR)/behavioural.v | sort -u \
		| comm -12 - $(GATE_MODEL_DIR)/defined.txt > $(GATE_CHECK_DIR)/compared.txt
	{ echo "read_verilog $(GATE_CHECK_DIR)/behavioural.v $(GATE_CHECK_DIR)/liberty.v"; \
		awk '{ print "miter -equiv -flatten -make_assert " $$1 " " $$1 "_liberty miter_" $$1; \
			print "sat -verify -prove-asserts miter_" $$1 }' $(GATE_CHECK_DIR)/compared.txt; } > $(GATE_CHECK_DIR)/check.ys
	@$(YOSYS) -q -l $(GATE_CHECK_DIR)/check.log -s $(GATE_CHECK_DIR)/check.ys > /dev/null 2>&1 \
		|| { grep -B5 "ERROR" $(GATE_CHECK_DIR)/check.log | tail -20; echo "gate-cells-check: FAIL"; exit 1; }
	@compared=$$(wc -l < $(GATE_CHECK_DIR)/compared.txt); proven=$$(grep -c "no model found: SUCCESS" $(GATE_CHECK_DIR)/check.log); \
	if [ $$compared -eq 0 ] || [ $$proven -ne $$compared ]; then \
		echo "gate-cells-check: FAIL, $$proven of $$compared models proven"; exit 1; fi; \
	echo "gate-cells-check: $$proven combinational models proven equal to the behavioural models"
	@command -v $(IVERILOG) > /dev/null || { echo "gate-cells-check: FAIL, $(IVERILOG) is not on PATH"; exit 1; }
	$(IVERILOG) -g2012 -o $(GATE_CHECK_DIR)/cells.vvp -s tb_cells dv/gate/tb_cells.sv \
		$(filter %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(GATE_CHECK_DIR)/liberty.v > $(GATE_CHECK_DIR)/compile.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(GATE_CHECK_DIR)/compile.log | tail -20; echo "gate-cells-check: FAIL, no sequential check"; exit 1; }
	@$(VVP) -n $(GATE_CHECK_DIR)/cells.vvp > $(GATE_CHECK_DIR)/sequential.log 2>&1 || true
	@cat $(GATE_CHECK_DIR)/sequential.log
	@sequential=$$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(GATE_MODELS) | sort -u \
		| comm -23 - $(GATE_CHECK_DIR)/compared.txt | wc -l); \
	if [ $$sequential -ne 23 ]; then echo "gate-cells-check: FAIL, $$sequential sequential models, tb_cells.sv compares 23"; exit 1; fi
	@grep -q "^tb_cells: PASS" $(GATE_CHECK_DIR)/sequential.log || { echo "gate-cells-check: FAIL"; exit 1; }
	@echo "gate-cells-check: PASS, every model equal to the behavioural model of its cell"

GATE_VERILATOR_WORK = $(GATE_WORK)/verilator
GATE_VERILATOR_JOBS ?= $(or $(BUILD_JOBS),1)
GATE_INIT_SEED ?= $(GATE_SEED)
GATE_VERILATOR_FLAGS ?= --cc --exe --main --timing --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --timescale 1ns/10ps --top-module tb_gate

# Every cell type named in the netlist must have a model. Physical cells get empty modules, and any
# other missing type fails the build with its name.
$(GATE_VERILATOR_WORK)/physical_cells.v: $(GATE_WORK)/netlist.txt $(GATE_NETLIST) $(GATE_MODELS)
	@mkdir -p $(@D)
	awk '$$1 ~ /_ASAP7_75t_[A-Z]+$$/ { print $$1 }' $(GATE_NETLIST) | sort -u > $(@D)/cells_used.txt
	@comm -23 $(@D)/cells_used.txt $(GATE_MODEL_DIR)/defined.txt > $(@D)/cells_undefined.txt
	@grep -E '^($(subst %,.*,$(subst $(eval) ,|,$(strip $(GATE_PHYSICAL_CELLS)))))$$' $(@D)/cells_undefined.txt \
		> $(@D)/cells_physical.txt || true
	@missing=$$(comm -23 $(@D)/cells_undefined.txt $(@D)/cells_physical.txt); \
	for cell in $$missing; do \
		if grep -qx $$cell $(GATE_MODEL_DIR)/no_function.txt; then echo "  $$cell: no function in the liberty"; \
		else echo "  $$cell: not in the liberty files"; fi; done; \
	if [ -n "$$missing" ]; then echo "gate: FAIL, $(GATE_LABEL) uses cells without a model"; exit 1; fi
	@echo "gate: $$(wc -l < $(@D)/cells_used.txt) cell types in $(GATE_LABEL), $$(wc -l < $(@D)/cells_physical.txt) physical"
	awk '{ print "module " $$1 "();\nendmodule" }' $(@D)/cells_physical.txt > $@

# Verilator runs two-state, so every flop, latch and RAM word without reset starts at a random value
# from GATE_INIT_SEED instead of X. The output check then shows that no output beat depends on them.
$(GATE_VERILATOR_WORK)/obj/Vtb_gate.mk: $(GATE_VERILATOR_WORK)/physical_cells.v dv/gate/tb_gate.sv $(GATE_MACROS)
	@command -v $(VERILATOR) > /dev/null || { echo "gate: FAIL, $(VERILATOR) is not on PATH"; exit 1; }
	rm -rf $(@D)
	$(GATE_TIME) -f "verilate: %e s wall, %M kB peak memory" -o $(GATE_VERILATOR_WORK)/verilate.time \
		$(VERILATOR) $(GATE_VERILATOR_FLAGS) -Mdir $(@D) -o Vtb_gate dv/gate/tb_gate.sv \
		$(abspath $(GATE_NETLIST)) $(GATE_MACROS) $(GATE_MODELS) $(GATE_VERILATOR_WORK)/physical_cells.v \
		> $(GATE_VERILATOR_WORK)/verilate.log 2>&1 || { grep -A3 "^%Error" $(GATE_VERILATOR_WORK)/verilate.log | head -40; \
		cat $(GATE_VERILATOR_WORK)/verilate.time; echo "gate: FAIL, Verilator could not read $(GATE_LABEL)"; exit 1; }
	@cat $(GATE_VERILATOR_WORK)/verilate.time

# The generated code of a netlist is hundreds of files of straight-line code, which take the compiler
# far longer at -Os than the short run gains, so it is built without optimization.
GATE_VERILATOR_OPT ?= -O0

$(GATE_VERILATOR_WORK)/Vtb_gate: $(GATE_VERILATOR_WORK)/obj/Vtb_gate.mk
	$(GATE_TIME) -f "C++ build: %e s wall, %M kB peak memory" -o $(@D)/build.time \
		env OBJCACHE= $(MAKE) -j $(GATE_VERILATOR_JOBS) -C $(@D)/obj -f Vtb_gate.mk OPT_FAST=$(GATE_VERILATOR_OPT) \
		> $(@D)/build.log 2>&1 \
		|| { tail -30 $(@D)/build.log; cat $(@D)/build.time; echo "gate: FAIL, $(GATE_LABEL) did not compile"; exit 1; }
	@cat $(@D)/build.time
	mv $(@D)/obj/Vtb_gate $@

# the log is capped at 1 GB, because a process that loops after $finish fills the disk in minutes
gate-sim-verilator: $(GATE_VERILATOR_WORK)/Vtb_gate $(GATE_VECTORS)
	$(call gate_vectors_generate,$(GATE_VERILATOR_WORK),gate-sim-verilator)
	@ulimit -f 1000000; $(GATE_TIME) -f "gate-sim-verilator: %e s wall, %M kB peak memory" \
		-o $(GATE_VERILATOR_WORK)/gate-sim-verilator.time $(GATE_VERILATOR_WORK)/Vtb_gate +stimulus=$(GATE_VERILATOR_WORK)/stimulus.txt \
		+seen=$(GATE_VERILATOR_WORK)/seen.txt +reset_cycles=$(GATE_RESET_CYCLES) \
		+verilator+rand+reset+2 +verilator+seed+$(GATE_INIT_SEED) \
		> $(GATE_VERILATOR_WORK)/gate-sim-verilator.log 2>&1 || true; \
		cat $(GATE_VERILATOR_WORK)/gate-sim-verilator.log $(GATE_VERILATOR_WORK)/gate-sim-verilator.time; \
		$(call gate_vectors_verdict,$(GATE_VERILATOR_WORK),gate-sim-verilator)
