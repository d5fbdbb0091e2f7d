+incdir+include
-f dv/unit/retention/rtl.f
dv/unit/retention/tb_retention.sv
