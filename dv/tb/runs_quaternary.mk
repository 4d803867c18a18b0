TOP_TB_RUNS += coherent:ber_2rc_h14 coherent:ber_3rc_h12 noncoherent:ber_2rc_h14 noncoherent:ber_3rc_h12
TOP_TB_RUNS += coherent:acquire_quarter_2rc coherent:acquire_quarter_3rc \
	noncoherent:acquire_quarter_2rc noncoherent:acquire_quarter_3rc
TOP_TB_PLAIN_TESTS += acquire_quarter_%
TOP_TB_SOURCES += $(filter-out $(TOP_TB_SOURCES),dv/model/pg_float_model.cpp)
TOP_TB_HEADERS += $(filter-out $(TOP_TB_HEADERS),dv/model/pg_float_model.h)

# BER tests on test seeds besides the committed one, outside the per-landing run
QUATERNARY_DRAW_SEEDS := 2 3 4
QUATERNARY_DRAW_TESTS := ber_2rc_h14 ber_3rc_h12
QUATERNARY_DRAW_DIR := $(TOP_TB_LOGS)/draws
QUATERNARY_DRAW_BUILDS := coherent noncoherent
QUATERNARY_DRAW_LOGS := $(foreach seed,$(QUATERNARY_DRAW_SEEDS),$(foreach build,$(QUATERNARY_DRAW_BUILDS),\
	$(foreach test,$(QUATERNARY_DRAW_TESTS),$(QUATERNARY_DRAW_DIR)/$(build).$(test).seed$(seed).log)))

.PHONY: quaternary-draws

define quaternary_draw_rule
$(QUATERNARY_DRAW_DIR)/$(1).$(2).seed$(3).log: FORCE | $(TOP_TB_DIR)/$(1)/Vtb_top
	@mkdir -p $$(@D)
	@status=0; $(TOP_TB_DIR)/$(1)/Vtb_top $(2) --seed $(3) > $$@ 2>&1 || status=$$$$?; \
	grep -qE "^(PASS|FAIL) " $$@ || echo "FAIL $(1).$(2) (no verdict, exit $$$$status)" >> $$@
endef
$(foreach seed,$(QUATERNARY_DRAW_SEEDS),$(foreach build,$(QUATERNARY_DRAW_BUILDS),$(foreach test,$(QUATERNARY_DRAW_TESTS),\
	$(eval $(call quaternary_draw_rule,$(build),$(test),$(seed))))))

quaternary-draws: $(QUATERNARY_DRAW_LOGS)
	@passed=0; failed=0; \
	for log in $(QUATERNARY_DRAW_LOGS); do \
		name=$$(basename $$log .log); echo "$$name:"; \
		grep -E "^  ([0-9a-z_]+ Es/N0 |error @|[0-9]+ cycles in )" $$log || true; \
		if grep -q "^PASS " $$log && ! grep -q "^FAIL " $$log; then passed=$$((passed + 1)); echo "PASS $$name"; \
		else failed=$$((failed + 1)); echo "FAIL $$name"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(QUATERNARY_DRAW_LOGS)) && test $$passed -gt 0
