rtl/bhm_pkg.sv
rtl/bhm_sync.sv
rtl/bhm_timing_timer.sv
rtl/bhm_timing.sv
rtl/bhm_refresh.sv
rtl/bhm_temp_filter.sv
