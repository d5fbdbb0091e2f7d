+incdir+include
-f dv/unit/retention_ctrl/rtl.f
dv/unit/retention_ctrl/tb_retention_ctrl.sv
