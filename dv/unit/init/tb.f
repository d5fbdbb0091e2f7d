+incdir+include
rtl/bhm_pkg.sv
rtl/bhm_init.sv
dv/unit/init/tb_init.sv
