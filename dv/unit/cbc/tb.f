-f dv/unit/cbc/rtl.f
dv/unit/cbc/tb_cbc.sv
