CORNERS_TESTS := isolate_reconfigure isolate_flood isolate_noise mode_change slow_channel reset_neighbours timing_slip
TOP_TB_RUNS += $(foreach test,$(CORNERS_TESTS),coherent:$(test) noncoherent:$(test))
TOP_TB_PARTS_mode_change := 4
TOP_TB_SHARED_FIRST += mode_change
