-f dv/unit/refresh/rtl.f
dv/unit/refresh/flight_register.sv
dv/unit/refresh/tb_timing.sv
dv/formal/bhm_timing_check.sv
dv/formal/bhm_timing_bind.sv
