-f dv/unit/refresh/rtl.f
dv/unit/refresh/tb_refresh.sv
