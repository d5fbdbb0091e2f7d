+incdir+include
rtl/bhm_pkg.sv
rtl/bhm_ecc_pkg.sv
dv/unit/ecc/tb_ecc.sv
