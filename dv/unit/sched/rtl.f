rtl/bhm_pkg.sv
rtl/bhm_rr_arb.sv
rtl/bhm_age_matrix.sv
rtl/bhm_txq.sv
rtl/bhm_sched_stage1.sv
rtl/bhm_sched.sv
rtl/bhm_timing_timer.sv
rtl/bhm_timing.sv
rtl/bhm_dlq.sv
