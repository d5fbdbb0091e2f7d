-f dv/unit/cbc/rtl.f
dv/tb/bhm_ecc_ref_pkg.sv
dv/unit/cbc/tb_cbc.sv
