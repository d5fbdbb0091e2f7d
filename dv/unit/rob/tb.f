-f dv/unit/rob/rtl.f
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
dv/unit/rob/tb_rob.sv
dv/formal/bhm_rr_arb_check.sv
dv/formal/bhm_rr_arb_bind.sv
dv/formal/bhm_rob_check.sv
dv/formal/bhm_rob_bind.sv
