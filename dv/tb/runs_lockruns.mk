TOP_TB_RUNS += coherent:interrupted_runs noncoherent:interrupted_runs
