rtl/pg_pkg.sv
rtl/pg_admission.sv
rtl/pg_apb_channel.sv
rtl/pg_apb_regs.sv
rtl/pg_bmu.sv
rtl/pg_bmu_project.sv
rtl/pg_cpm_demod.sv
rtl/pg_det_project.sv
rtl/pg_det_queue.sv
rtl/pg_det_ted.sv
rtl/pg_det_lock_stats.sv
rtl/pg_det_fdd.sv
rtl/pg_det_masked_sum.sv
rtl/pg_egress.sv
rtl/pg_egress_queue.sv
rtl/pg_error_detectors.sv
rtl/pg_farrow.sv
rtl/pg_front_end.sv
rtl/pg_front_queue.sv
rtl/pg_ingress.sv
rtl/pg_ingress_write_queue.sv
rtl/pg_lock_rules.sv
rtl/pg_lock_window.sv
rtl/pg_lock_monitor.sv
rtl/pg_loop_filters.sv
rtl/pg_loop_gain.sv
rtl/pg_mf_bank.sv
rtl/pg_mf_lane.sv
rtl/pg_nco_derotator.sv
rtl/pg_profile_store.sv
rtl/pg_ram_1r1w.sv
rtl/pg_ram_1rw.sv
rtl/pg_reset_sync.sv
rtl/pg_sample_fifo.sv
rtl/pg_scheduler.sv
rtl/pg_scheduler_arbiter.sv
rtl/pg_sine_table.sv
rtl/pg_vit_acs.sv
rtl/pg_vit_best.sv
rtl/pg_vit_reference.sv
rtl/pg_viterbi.sv
