`verilator_config

// package constants that only the documents and testbenches use
lint_off -rule UNUSEDPARAM -file "*rtl/pg_pkg.sv"

// the scheduler's channel count shadows the package constant so the proof can build four channels
lint_off -rule VARHIDDEN -file "*rtl/pg_scheduler.sv" -match "*NUM_CHANNELS*"
lint_off -rule VARHIDDEN -file "*dv/checkers/pg_scheduler_checker.sv" -match "*NUM_CHANNELS*"

// each unit reads only its own fields of the shared configuration struct and job descriptor
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_*.sv" -match "*_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_*.sv" -match "*cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_*.sv" -match "*_job'*"

// checkers observe only the fields their properties name
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*.sv"

// the branch metrics use only the on-time outputs of the filter bank
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_bmu.sv" -match "*mf_bmu_fresh*"

// the detectors take the mid output from the stored symbol and ignore the survivor bookkeeping fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_error_detectors.sv" -match "*mf_bmu_fresh*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_error_detectors.sv" -match "*vit_det_branch*"

// the queue's job tag and fill count are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_error_detectors.sv" -match "*'head_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_error_detectors.sv" -match "*'queue_count'*"

// low bits dropped by the rounding shift and the top bits cleared by saturation
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_project.sv" -match "*sum_s3*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_project.sv" -match "*rounded*"

// the trellis ignores the coherence weight of the profile header
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_viterbi.sv" -match "*input_header*"

// gain registers hold their fields in bits 20:0 of the written word
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_apb_channel.sv" -match "*'word'*"

// low bits dropped by the rounding shift of the reference correlations
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_lock_stats.sv" -match "*_product_s7*"

// the noncoherent build forms no phase coherence, so the on-time outputs, angles and PED sum go unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_lock_stats.sv" -match "*'det_stats_ontime_s0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_lock_stats.sv" -match "*'det_stats_angle_s0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_lock_stats.sv" -match "*'det_stats_mask_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_det_lock_stats.sv" -match "*'det_stats_quadrature_s6'*"

// the monitor takes every error of a job but never the quadrature error of the frequency loop
lint_off -rule UNUSEDSIGNAL -file "*rtl/pg_lock_monitor.sv" -match "*'errors_s1'*"

// the register-file checker starts its reset history known, so it can judge PREADY from the first edge
lint_off -rule PROCASSINIT -file "*dv/checkers/pg_apb_regs_checker.sv" -match "*reset_seen*"
