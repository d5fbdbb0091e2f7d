+incdir+include
-f dv/unit/sched/rtl.f
dv/unit/sched/sched_timing_checker.sv
dv/unit/sched/tb_sched.sv
