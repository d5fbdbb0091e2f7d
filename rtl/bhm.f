rtl/bhm_pkg.sv
rtl/bhm_ecc_pkg.sv
rtl/bhm_fifo.sv
rtl/bhm_rr_arb.sv
rtl/bhm_sync.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_age_matrix.sv
rtl/bhm_addr_map.sv
rtl/bhm_axi_split.sv
rtl/bhm_wdb.sv
rtl/bhm_bresp.sv
rtl/bhm_host_port.sv
rtl/bhm_rob_wr.sv
rtl/bhm_rob.sv
rtl/bhm_txq.sv
rtl/bhm_sched_stage1.sv
rtl/bhm_sched.sv
rtl/bhm_timing_timer.sv
rtl/bhm_timing.sv
rtl/bhm_refresh.sv
rtl/bhm_temp_filter.sv
rtl/bhm_rd_return.sv
rtl/bhm_replay.sv
rtl/bhm_dlq.sv
rtl/bhm_phy_port.sv
rtl/bhm_pc.sv
rtl/bhm_init.sv
rtl/bhm_sb_rx.sv
rtl/bhm_ram_sp.sv
rtl/bhm_wrt.sv
rtl/bhm_sweep_timer.sv
rtl/bhm_ret_ctrl.sv
rtl/bhm_retention.sv
rtl/bhm_power.sv
rtl/bhm_regs.sv
rtl/bhm_top.sv
