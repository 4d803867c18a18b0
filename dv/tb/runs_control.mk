CONTROL_TESTS := reserve_fill reserve_race reset_during_flush shadow_admission reset_in_flight commit_at_apply profile_header \
	context_replace
TOP_TB_RUNS += $(foreach test,$(CONTROL_TESTS),coherent:$(test) noncoherent:$(test))
