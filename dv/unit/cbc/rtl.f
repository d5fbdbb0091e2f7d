rtl/bhm_pkg.sv
rtl/bhm_ecc_pkg.sv
rtl/bhm_cbc.sv
