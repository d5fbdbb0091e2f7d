+incdir+include
rtl/bhm_pkg.sv
rtl/bhm_regs_map.sv
rtl/bhm_regs_status.sv
rtl/bhm_regs_ecc.sv
rtl/bhm_regs.sv
