rtl/bhm_pkg.sv
rtl/bhm_ecc_pkg.sv
rtl/bhm_rd_return.sv
rtl/bhm_replay.sv
rtl/bhm_phy_port.sv
