-f rtl/pg_rtl.f
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_64x64.sv
dv/checkers/pg_apb_regs_checker.sv
dv/checkers/pg_bmu_checker.sv
dv/checkers/pg_egress_checker.sv
dv/checkers/pg_error_detectors_checker.sv
dv/checkers/pg_front_end_checker.sv
dv/checkers/pg_ingress_checker.sv
dv/checkers/pg_lock_monitor_checker.sv
dv/checkers/pg_loop_filters_checker.sv
dv/checkers/pg_mf_bank_checker.sv
dv/checkers/pg_scheduler_checker.sv
dv/checkers/pg_softreset_checker.sv
dv/checkers/pg_viterbi_checker.sv
dv/checkers/pg_cover_points.sv
