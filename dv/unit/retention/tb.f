+incdir+include
-f dv/unit/retention/rtl.f
dv/unit/retention/tb_retention.sv
dv/formal/bhm_dlq_check.sv
dv/formal/bhm_dlq_bind.sv
