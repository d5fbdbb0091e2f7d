rtl/bhm_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
dv/unit/rob/tb_ram_shape.sv
dv/unit/rob/tb_ram.sv
