rtl/bhm_pkg.sv
rtl/bhm_sb_rx.sv
rtl/bhm_dlq.sv
