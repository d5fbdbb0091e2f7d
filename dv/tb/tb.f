+incdir+include
+incdir+dv/tests
dv/tb/bhm_tb_pkg.sv
dv/tb/bhm_mem_model.sv
dv/tb/bhm_scoreboard.sv
dv/tb/bhm_axi_bfm.sv
dv/tb/bhm_axi_checker.sv
dv/tb/bhm_apb_bfm.sv
dv/tb/bhm_apb_checker.sv
dv/tb/tb_top.sv
