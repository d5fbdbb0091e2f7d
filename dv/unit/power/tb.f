+incdir+include
rtl/bhm_pkg.sv
rtl/bhm_power.sv
dv/unit/power/tb_power.sv
