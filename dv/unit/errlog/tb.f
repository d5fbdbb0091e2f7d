+incdir+include
-f dv/unit/errlog/rtl.f
dv/unit/errlog/tb_errlog.sv
