FLOW_UNIT_DIR := build/flow

.PHONY: unit-flow

# the layout report on committed copies of a routed block, one edit a case
unit-flow:
	$(PYTHON) dv/unit/flow/pnr_report_cases.py --work $(FLOW_UNIT_DIR)
