-f dv/unit/refresh/rtl.f
dv/unit/refresh/tb_timing.sv
