+incdir+include
-f dv/unit/phy_port/rtl.f
dv/unit/phy_port/tb_phy_port.sv
