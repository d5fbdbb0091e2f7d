+incdir+include
-f dv/unit/phy_port/rtl.f
dv/tb/bhm_ecc_ref_pkg.sv
dv/unit/phy_port/tb_phy_port.sv
dv/formal/bhm_replay_check.sv
dv/formal/bhm_replay_bind.sv
