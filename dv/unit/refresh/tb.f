-f dv/unit/refresh/rtl.f
dv/unit/refresh/flight_register.sv
dv/unit/refresh/tb_refresh.sv
