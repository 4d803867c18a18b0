IVERILOG ?= iverilog
VVP ?= vvp
GATE_TIME ?= /usr/bin/time
FLOW_HOME ?= /opt/orfs/flow

GATE_DIR := build/gate
GATE_NETLIST ?= build/syn/results/asap7/pg_cpm_demod/base/1_2_yosys.v
GATE_WORK := $(GATE_DIR)/$(basename $(notdir $(GATE_NETLIST)))
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v)
GATE_MACROS := rtl/macros/fakeram7_256x256.sv rtl/macros/fakeregfile_64x64.sv

GATE_RESET_CYCLES ?= 16
GATE_X_CYCLES ?= 2000
GATE_CHANNELS ?= 0,9
GATE_SYMBOLS ?= 200
GATE_DRAIN ?= 3000
GATE_SEED ?= 1

GATE_VECTORS := $(GATE_DIR)/gate_vectors
GATE_VECTOR_SOURCES := dv/gate/gate_vectors.cpp dv/model/pg_model.cpp dv/tb/cpm_modulator.cpp
GATE_RTL_NETLIST := $(GATE_DIR)/rtl/pg_cpm_demod_rtl.v

.PHONY: gate-x gate-sim gate-rtl-netlist gate-inputs gate-netlist-path

# a netlist or cell file that is missing fails the check instead of skipping it
gate-inputs:
	@test -f $(GATE_NETLIST) || { echo "gate: FAIL, netlist $(GATE_NETLIST) is missing (run make synth or set GATE_NETLIST)"; exit 1; }
	@for file in $(GATE_CELLS) $(GATE_MACROS); do \
		test -f $$file || { echo "gate: FAIL, cell model $$file is missing"; exit 1; }; done
	@command -v $(IVERILOG) > /dev/null || { echo "gate: FAIL, $(IVERILOG) is not on PATH"; exit 1; }

# the compiled netlist is rebuilt when GATE_NETLIST names another file of the same name
gate-netlist-path: gate-inputs
	@mkdir -p $(GATE_WORK)
	@echo "$(abspath $(GATE_NETLIST))" | cmp -s - $(GATE_WORK)/netlist.txt || \
		echo "$(abspath $(GATE_NETLIST))" > $(GATE_WORK)/netlist.txt

# the sequential cell file gives "sorry: ifnone with an edge-sensitive path" for its timing paths,
# which Icarus drops together with every specify block, so those lines are filtered from the log
$(GATE_WORK)/sim.vvp: $(GATE_WORK)/netlist.txt $(GATE_NETLIST) dv/gate/tb_gate.sv $(GATE_MACROS)
	$(GATE_TIME) -f "compile: %e s wall, %M kB peak memory" -o $(GATE_WORK)/compile.time \
		$(IVERILOG) -g2012 -o $@.tmp -s tb_gate dv/gate/tb_gate.sv $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
		> $(GATE_WORK)/compile.log 2>&1 || { grep -v "sorry: ifnone" $(GATE_WORK)/compile.log | tail -30; \
		echo "gate: FAIL, Icarus could not compile $(GATE_NETLIST)"; exit 1; }
	@grep -v "sorry: ifnone" $(GATE_WORK)/compile.log | head -20 || true
	@cat $(GATE_WORK)/compile.time
	mv $@.tmp $@

gate-x: gate-netlist-path
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(GATE_WORK)/sim.vvp
	@$(GATE_TIME) -f "gate-x: %e s wall, %M kB peak memory" -o $(GATE_WORK)/gate-x.time \
		$(VVP) -n $(GATE_WORK)/sim.vvp +x_cycles=$(GATE_X_CYCLES) +reset_cycles=$(GATE_RESET_CYCLES) \
		> $(GATE_WORK)/gate-x.log 2>&1 || true; \
		cat $(GATE_WORK)/gate-x.log $(GATE_WORK)/gate-x.time; \
		if grep -q "^tb_gate: PASS" $(GATE_WORK)/gate-x.log && ! grep -q "^tb_gate: FAIL" $(GATE_WORK)/gate-x.log; then \
			echo "gate-x: PASS, $(GATE_NETLIST) from X, $(GATE_RESET_CYCLES) reset cycles, control outputs known for $(GATE_X_CYCLES) cycles"; \
		else echo "gate-x: FAIL, $(GATE_NETLIST)"; exit 1; fi

$(GATE_VECTORS): $(GATE_VECTOR_SOURCES) dv/model/pg_model.h dv/tb/cpm_modulator.h include/pg_cpm_regs.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/tb -Iinclude -o $@ $(GATE_VECTOR_SOURCES)

gate-sim: gate-netlist-path $(GATE_VECTORS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(GATE_WORK)/sim.vvp
	@rm -f $(GATE_WORK)/stimulus.txt $(GATE_WORK)/expected.txt $(GATE_WORK)/seen.txt
	@$(GATE_VECTORS) generate --stimulus $(GATE_WORK)/stimulus.txt --expected $(GATE_WORK)/expected.txt \
		--cases dv/tests/cases --channels $(GATE_CHANNELS) --symbols $(GATE_SYMBOLS) --drain $(GATE_DRAIN) \
		--seed $(GATE_SEED) || { echo "gate-sim: FAIL, no stimulus"; exit 1; }
	@$(GATE_TIME) -f "gate-sim: %e s wall, %M kB peak memory" -o $(GATE_WORK)/gate-sim.time \
		$(VVP) -n $(GATE_WORK)/sim.vvp +stimulus=$(GATE_WORK)/stimulus.txt +seen=$(GATE_WORK)/seen.txt \
		+reset_cycles=$(GATE_RESET_CYCLES) > $(GATE_WORK)/gate-sim.log 2>&1 || true; \
		cat $(GATE_WORK)/gate-sim.log $(GATE_WORK)/gate-sim.time; \
		tb=0; grep -q "^tb_gate: PASS" $(GATE_WORK)/gate-sim.log && ! grep -q "^tb_gate: FAIL" $(GATE_WORK)/gate-sim.log || tb=1; \
		compare=0; $(GATE_VECTORS) compare $(GATE_WORK)/expected.txt $(GATE_WORK)/seen.txt || compare=1; \
		if [ $$tb -eq 0 ] && [ $$compare -eq 0 ]; then \
			echo "gate-sim: PASS, $(GATE_NETLIST) bit-exact with the model on channels $(GATE_CHANNELS)"; \
		else echo "gate-sim: FAIL, $(GATE_NETLIST)"; exit 1; fi

# the RTL elaborated by Yosys, for running the testbench in Icarus, which cannot read the RTL itself
gate-rtl-netlist: $(GATE_RTL_NETLIST)

$(GATE_RTL_NETLIST): $(wildcard rtl/*.sv) $(GATE_MACROS) rtl/pg_rtl.f
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/yosys.log -p "read_slang --top $(TOP) -G COHERENT=1 -f rtl/pg_rtl.f $(GATE_MACROS) \
		--blackboxed-module fakeram7_256x256 --blackboxed-module fakeregfile_64x64; \
		hierarchy -top $(TOP); proc; bwmuxmap; opt_clean; write_verilog -noattr $@"
