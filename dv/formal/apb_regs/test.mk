APB_FORMAL_DIR := build/formal/apb_regs
# the register file before its read multiplexers left the channel and profile blocks
APB_FORMAL_BASE ?= 057185f

.PHONY: formal-apb-regs apb-regs-base apb-regs-ports apb-regs-equivalence

formal-apb-regs: apb-regs-ports apb-regs-equivalence

apb-regs-base:
	@mkdir -p $(APB_FORMAL_DIR)/base
	@for file in pg_apb_regs pg_apb_channel pg_profile_store; do \
		git show $(APB_FORMAL_BASE):rtl/$$file.sv > $(APB_FORMAL_DIR)/base/$$file.sv \
			|| { echo "formal-apb-regs: FAIL, rtl/$$file.sv of $(APB_FORMAL_BASE) is not in the history"; exit 1; }; \
	done

# no output of a layout block of the register file in the combinational cone of its inputs,
# and the probe finds the paths that the base revision had
apb-regs-ports: apb-regs-base
	$(PYTHON) dv/formal/apb_regs/ports.py --out $(APB_FORMAL_DIR)/ports

# the register file at its layout block's size equals the base revision at every output in
# every cycle, by induction over the paired flops
apb-regs-equivalence: apb-regs-base
	$(YOSYS) -q -l $(APB_FORMAL_DIR)/equivalence.log -s dv/formal/apb_regs/equivalence.ys > /dev/null \
		|| { grep -A3 "EQUIV_STATUS" $(APB_FORMAL_DIR)/equivalence.log | tail -3; \
		echo "apb-regs-equivalence: FAIL, see $(APB_FORMAL_DIR)/equivalence.log"; exit 1; }
	@grep -q "Equivalence successfully proven" $(APB_FORMAL_DIR)/equivalence.log \
		|| { echo "apb-regs-equivalence: FAIL, no proof in $(APB_FORMAL_DIR)/equivalence.log"; exit 1; }
	@grep "Of those cells" $(APB_FORMAL_DIR)/equivalence.log
	@echo "apb-regs-equivalence: PASS against $(APB_FORMAL_BASE)"
