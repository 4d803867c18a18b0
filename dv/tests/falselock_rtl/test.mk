FALSELOCK_RTL_NEEDED := 19
FALSELOCK_RTL_RUNS := coherent.a coherent.b noncoherent.a noncoherent.b
FALSELOCK_RTL_SIMULATIONS := $(foreach build,coherent noncoherent,$(foreach part,a b,$(build):false_lock_rtl_$(part)))
FALSELOCK_RTL_LOGS := $(call top_tb_logs,$(FALSELOCK_RTL_SIMULATIONS))

TARGET_TESTS += target-false-lock-rtl
TOP_TB_TARGET_RUNS += $(FALSELOCK_RTL_SIMULATIONS)
TOP_TB_FIRST += false_lock_rtl_a false_lock_rtl_b
TOP_TB_PLAIN_TESTS += false_lock_rtl_%

.PHONY: target-false-lock-rtl

# simulations of ten channels each; both builds need 19 of 20
target-false-lock-rtl: $(FALSELOCK_RTL_LOGS)
	@failed=0; \
	for run in $(FALSELOCK_RTL_RUNS); do \
		build=$${run%.*}; part=$${run#*.}; name=$$build.false_lock_rtl_$$part; log=$(TOP_TB_LOGS)/$$name.log; \
		cat $$log; \
		if grep -q "^PASS $$name$$" $$log; then :; \
		elif grep -q "^top.$$name " $(KNOWN_ISSUES) && $(call top_tb_excusable,$$log); then \
			echo "FAIL $$name (known issue: $$(grep "^top.$$name " $(KNOWN_ISSUES) | cut -d' ' -f2-))"; \
		else echo "FAIL $$name (no pass verdict)"; failed=$$((failed + 1)); fi; \
	done; \
	for build in coherent noncoherent; do \
		good=0; runs=0; \
		for part in a b; do \
			line=$$(grep -E "^  locked correctly [0-9]+ of [0-9]+ " $(TOP_TB_LOGS)/$$build.false_lock_rtl_$$part.log); \
			if [ -z "$$line" ]; then runs=-1; break; fi; \
			set -- $$line; good=$$((good + $$3)); runs=$$((runs + $$5)); \
		done; \
		if [ $$runs -ne 20 ]; then \
			echo "FAIL $$build.false_lock_rtl (a simulation left no lock figure)"; failed=$$((failed + 1)); \
		elif [ $$good -ge $(FALSELOCK_RTL_NEEDED) ]; then \
			echo "PASS $$build.false_lock_rtl $$good of 20 runs locked correctly (need $(FALSELOCK_RTL_NEEDED))"; \
		elif grep -q "^top.$$build.false_lock_rtl " $(KNOWN_ISSUES); then \
			echo "FAIL $$build.false_lock_rtl $$good of 20 runs locked correctly (need $(FALSELOCK_RTL_NEEDED), known issue)"; \
		else \
			echo "FAIL $$build.false_lock_rtl $$good of 20 runs locked correctly (need $(FALSELOCK_RTL_NEEDED))"; \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	test $$failed -eq 0
