rtl/bhm_pkg.sv
rtl/bhm_sb_rx.sv
+incdir+include
dv/unit/sb_rx/tb_sb_rx.sv
