+incdir+include
rtl/bhm_pkg.sv
rtl/bhm_errlog.sv
dv/unit/errlog/tb_errlog_leak.sv
