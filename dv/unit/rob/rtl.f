rtl/bhm_pkg.sv
rtl/bhm_rr_arb.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_rob_wr.sv
rtl/bhm_rob.sv
