TOP_TB_RUNS += noncoherent:acquire_12db noncoherent:acquire_8db \
	coherent:noise_only noncoherent:noise_only coherent:noise_only_3rc noncoherent:noise_only_3rc \
	coherent:phase_step noncoherent:phase_step \
	coherent:frequency_step noncoherent:frequency_step coherent:pull_in noncoherent:pull_in
TOP_TB_PARTS_noise_only_3rc := 4
