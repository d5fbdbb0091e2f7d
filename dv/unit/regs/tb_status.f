+incdir+include
rtl/bhm_pkg.sv
rtl/bhm_regs_status.sv
dv/unit/regs/tb_regs_status.sv
