# Unit netlists inside the RTL top. GATE_UNITS names the units whose netlists from make synth-unit
# replace their RTL, and every other unit stays RTL. The traffic is channels of different modes through
# acquisition into tracking, with every output word, the lock state and the lock counters compared
# with the bit-true model.
GATE_UNITS ?= pg_scheduler pg_egress
GATE_BUILD ?= coherent
GATE_UNIT_CAP ?= 3221225472
GATE_UNIT_JOBS ?= 2
GATE_UNIT_OPT ?= -O0

gate_unit_suffix := $(if $(filter noncoherent,$(GATE_BUILD)),-noncoherent,)
gate_unit_has_build = $(shell grep -qE 'parameter\s+(bit\s+)?COHERENT\b' rtl/$(1).sv 2>/dev/null && echo 1)
# a unit without the build parameter is the same netlist in both builds
gate_unit_netlist = $(GATE_UNIT_DIR)/syn$(if $(call gate_unit_has_build,$(1)),$(gate_unit_suffix),)-$(1)/results/asap7/$(1)/base/1_2_yosys.v

GATE_UNIT_NETLISTS = $(foreach unit,$(GATE_UNITS),$(call gate_unit_netlist,$(unit)))
# submodules of the unit netlists that stay RTL, for a unit too large for the limit in one piece
GATE_UNIT_RTL_PARTS ?=
GATE_UNIT_WORK = $(GATE_DIR)/units-$(GATE_BUILD)-$(subst $(eval) ,-,$(patsubst pg_%,%,$(GATE_UNITS)))$(if \
	$(strip $(GATE_UNIT_RTL_PARTS)),-rtl-$(subst $(eval) ,-,$(patsubst pg_%,%,$(GATE_UNIT_RTL_PARTS))),)
GATE_UNIT_RTL = $(filter-out $(addprefix rtl/,$(addsuffix .sv,$(GATE_UNITS))),$(shell cat rtl/pg_rtl.f))

# coherent: GMSK and quaternary 2RC lock within 3,000 symbols at 16 dB. The noncoherent 2RC window
# is 1,792 symbols, so that build runs 8,000.
GATE_TRAFFIC_CHANNELS ?= 0,9
GATE_TRAFFIC_MODES ?= gmsk,2rc_h14
GATE_TRAFFIC_ESN0 ?= 16
GATE_TRAFFIC_FREQ ?= 0.001
GATE_TRAFFIC_SYMBOLS_coherent = 3000
GATE_TRAFFIC_SYMBOLS_noncoherent = 8000
GATE_TRAFFIC_SEED_coherent = 2
GATE_TRAFFIC_SEED_noncoherent = 1
GATE_TRAFFIC_SYMBOLS ?= $(GATE_TRAFFIC_SYMBOLS_$(GATE_BUILD))
GATE_TRAFFIC_SEED ?= $(GATE_TRAFFIC_SEED_$(GATE_BUILD))
GATE_TRAFFIC_DRAIN ?= 6000
# the floor and loss-run fields of LOCK_WINDOW, 0 for the behaviour before the lock rules
GATE_TRAFFIC_FLOOR_WINDOWS ?= 0
GATE_TRAFFIC_LOSS_WINDOWS ?= 0

GATE_UNIT_FLAGS = --cc --exe --main --timing --x-assign unique --x-initial unique --output-split 20000 \
	-Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -Wno-MULTIDRIVEN --timescale 1ns/10ps --top-module tb_gate \
	$(if $(filter noncoherent,$(GATE_BUILD)),+define+GATE_NONCOHERENT,) $(GATE_UNIT_VERILATOR_OPTIONS)

.PHONY: gate-units gate-units-netlists

ifeq ($(filter $(GATE_BUILD),coherent noncoherent),)
$(error GATE_BUILD must be coherent or noncoherent)
endif

# Submodules of a unit netlist take a suffix, because their names can clash with RTL modules of the
# other units. The instances of a unit keep their parameters in the RTL parent, which Verilator then
# reports as parameters not found, and any port not found fails the build.
gate-units-netlists: gate-force $(GATE_MODELS)
	@mkdir -p $(GATE_UNIT_WORK)/netlists
	@for unit in $(GATE_UNITS); do \
		test -f rtl/$$unit.sv || { echo "gate-units: FAIL, no RTL unit $$unit"; exit 1; }; done
	@for file in $(GATE_UNIT_NETLISTS); do \
		test -f $$file || { echo "gate-units: FAIL, netlist $$file is missing (make synth-unit UNIT=name$(if $(gate_unit_suffix), BUILD=noncoherent,))"; exit 1; }; done
	@for file in $(GATE_UNIT_NETLISTS); do \
		unit=$$(basename $$(dirname $$(dirname $$file))); \
		sed -n 's/^module \([^ (]*\).*/\1/p' $$file | { grep -vx -e "$$unit" -e "\\\\.*" || true; } \
			| awk '{ gsub(/[][\\$$.^*]/, "\\\\&"); print "s/\\(^\\|[ (]\\)" $$0 "\\([ (]\\)/\\1" $$0 "_gate\\2/" }' \
			> $(GATE_UNIT_WORK)/netlists/$$unit.sed; \
		sed -f $(GATE_UNIT_WORK)/netlists/$$unit.sed $$file \
			| awk -v parts="$(GATE_UNIT_RTL_PARTS)" 'BEGIN { split(parts, list, " ") } \
				/^module \\/ { for (k in list) if (index($$2, "\\" list[k] "$$") == 1) drop = 1 } \
				drop { if ($$0 ~ /^endmodule/) drop = 0; next } \
				/^  \\/ { for (k in list) if (index($$1, "\\" list[k] "$$") == 1) $$0 = "  " list[k] " " substr($$0, length($$1) + 4) } \
				{ print }' > $(GATE_UNIT_WORK)/netlists/$$unit.v; \
		cells=$$(awk '$$1 ~ /_ASAP7_75t_[A-Z]+$$/ || $$1 ~ /^fake(ram|regfile)/ { n++ } END { print n + 0 }' $(GATE_UNIT_WORK)/netlists/$$unit.v); \
		echo "$$unit $$cells $$file" ; done > $(GATE_UNIT_WORK)/cells.txt
	@awk '{ total += $$2; print "gate-units: " $$1 " at gate level, " $$2 " cells" } END { print "gate-units: " total " cells in all" }' \
		$(GATE_UNIT_WORK)/cells.txt
	@cat $(GATE_UNIT_WORK)/netlists/*.v | awk '$$1 ~ /_ASAP7_75t_[A-Z]+$$/ { print $$1 }' | sort -u > $(GATE_UNIT_WORK)/cells_used.txt
	@comm -23 $(GATE_UNIT_WORK)/cells_used.txt $(GATE_MODEL_DIR)/defined.txt > $(GATE_UNIT_WORK)/cells_missing.txt
	@if [ -s $(GATE_UNIT_WORK)/cells_missing.txt ]; then sed 's/^/  no model: /' $(GATE_UNIT_WORK)/cells_missing.txt; \
		echo "gate-units: FAIL, cells without a model"; exit 1; fi

gate-units: gate-units-netlists $(GATE_VECTORS)
	@command -v $(VERILATOR) > /dev/null || { echo "gate-units: FAIL, $(VERILATOR) is not on PATH"; exit 1; }
	rm -rf $(GATE_UNIT_WORK)/obj
	@$(GATE_TIME) -f "verilate: %e s wall, %M kB peak memory" -o $(GATE_UNIT_WORK)/verilate.time \
		prlimit --as=$(GATE_UNIT_CAP) $(VERILATOR) $(GATE_UNIT_FLAGS) -Mdir $(GATE_UNIT_WORK)/obj -o Vtb_gate \
		dv/gate/tb_gate.sv $(GATE_UNIT_RTL) $(GATE_UNIT_WORK)/netlists/*.v $(GATE_MACROS) $(GATE_MODELS) \
		> $(GATE_UNIT_WORK)/verilate.log 2>&1 || { grep -A3 "^%Error" $(GATE_UNIT_WORK)/verilate.log | head -40; \
		cat $(GATE_UNIT_WORK)/verilate.time; echo "gate-units: FAIL, Verilator could not read the top with $(GATE_UNITS)"; exit 1; }
	@cat $(GATE_UNIT_WORK)/verilate.time
	@if grep "PINNOTFOUND" $(GATE_UNIT_WORK)/verilate.log | grep -v "Parameter not found"; then \
		echo "gate-units: FAIL, a port of a unit netlist does not match its RTL"; exit 1; fi
	@$(GATE_TIME) -f "C++ build: %e s wall, %M kB peak memory" -o $(GATE_UNIT_WORK)/build.time \
		prlimit --as=$(GATE_UNIT_CAP) env OBJCACHE= $(MAKE) -j $(GATE_UNIT_JOBS) -C $(GATE_UNIT_WORK)/obj -f Vtb_gate.mk \
		OPT_FAST=$(GATE_UNIT_OPT) OPT_SLOW=-O0 > $(GATE_UNIT_WORK)/build.log 2>&1 \
		|| { tail -30 $(GATE_UNIT_WORK)/build.log; cat $(GATE_UNIT_WORK)/build.time; echo "gate-units: FAIL, the top with $(GATE_UNITS) did not compile"; exit 1; }
	@cat $(GATE_UNIT_WORK)/build.time
	@rm -f $(GATE_UNIT_WORK)/stimulus.txt $(GATE_UNIT_WORK)/expected.txt $(GATE_UNIT_WORK)/seen.txt
	@$(GATE_VECTORS) generate --stimulus $(GATE_UNIT_WORK)/stimulus.txt --expected $(GATE_UNIT_WORK)/expected.txt \
		--cases dv/tests/cases --channels $(GATE_TRAFFIC_CHANNELS) --modes $(GATE_TRAFFIC_MODES) --build $(GATE_BUILD) \
		--symbols $(GATE_TRAFFIC_SYMBOLS) --esn0 $(GATE_TRAFFIC_ESN0) --freq $(GATE_TRAFFIC_FREQ) \
		--floor-windows $(GATE_TRAFFIC_FLOOR_WINDOWS) --loss-windows $(GATE_TRAFFIC_LOSS_WINDOWS) \
		--drain $(GATE_TRAFFIC_DRAIN) --seed $(GATE_TRAFFIC_SEED) || { echo "gate-units: FAIL, no stimulus"; exit 1; }
	@ulimit -f 1000000; $(GATE_TIME) -f "run: %e s wall, %M kB peak memory" -o $(GATE_UNIT_WORK)/run.time \
		prlimit --as=$(GATE_UNIT_CAP) $(GATE_UNIT_WORK)/obj/Vtb_gate +stimulus=$(GATE_UNIT_WORK)/stimulus.txt \
		+seen=$(GATE_UNIT_WORK)/seen.txt +reset_cycles=$(GATE_RESET_CYCLES) \
		+verilator+rand+reset+2 +verilator+seed+$(GATE_INIT_SEED) > $(GATE_UNIT_WORK)/run.log 2>&1 || true; \
		grep -v "^tb_gate: cycle" $(GATE_UNIT_WORK)/run.log; cat $(GATE_UNIT_WORK)/run.time; \
		tb=0; grep -q "^tb_gate: PASS" $(GATE_UNIT_WORK)/run.log && ! grep -q "^tb_gate: FAIL" $(GATE_UNIT_WORK)/run.log || tb=1; \
		compare=0; $(GATE_VECTORS) compare $(GATE_UNIT_WORK)/expected.txt $(GATE_UNIT_WORK)/seen.txt || compare=1; \
		if [ $$tb -eq 0 ] && [ $$compare -eq 0 ]; then \
			echo "gate-units: PASS, $(GATE_BUILD) top with $(GATE_UNITS) at gate level, bit-exact with the model"; \
		else echo "gate-units: FAIL, $(GATE_BUILD) top with $(GATE_UNITS) at gate level"; exit 1; fi
