rtl/bhm_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/bhm_ram_sp.sv
rtl/bhm_wrt.sv
rtl/bhm_sweep_timer.sv
rtl/bhm_ret_ctrl.sv
