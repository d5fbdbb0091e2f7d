+incdir+include
-f dv/unit/sched/rtl.f
dv/unit/sched/sched_timing_checker.sv
dv/unit/sched/tb_sched.sv
dv/formal/bhm_rr_arb_check.sv
dv/formal/bhm_rr_arb_bind.sv
dv/formal/bhm_age_matrix_check.sv
dv/formal/bhm_age_matrix_bind.sv
dv/formal/bhm_dlq_check.sv
dv/formal/bhm_dlq_bind.sv
dv/formal/bhm_sched_check.sv
dv/formal/bhm_sched_bind.sv
dv/formal/bhm_txq_check.sv
dv/formal/bhm_txq_bind.sv
