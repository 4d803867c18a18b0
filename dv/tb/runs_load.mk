LOAD_TESTS := load_limit
TOP_TB_RUNS += $(foreach test,$(LOAD_TESTS),coherent:$(test) noncoherent:$(test))
TOP_TB_PLAIN_TESTS += $(LOAD_TESTS)
TOP_TB_FIRST += $(LOAD_TESTS)
