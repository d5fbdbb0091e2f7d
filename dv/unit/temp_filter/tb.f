+incdir+include
rtl/bhm_sync.sv
rtl/bhm_temp_filter.sv
dv/unit/temp_filter/tb_temp_filter.sv
