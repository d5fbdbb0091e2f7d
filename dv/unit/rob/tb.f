-f dv/unit/rob/rtl.f
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
dv/unit/rob/tb_rob.sv
