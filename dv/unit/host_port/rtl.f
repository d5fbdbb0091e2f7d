rtl/bhm_pkg.sv
rtl/bhm_fifo.sv
rtl/bhm_rr_arb.sv
rtl/macros/fakeregfile_64x64.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_addr_map.sv
rtl/bhm_axi_split.sv
rtl/bhm_wdb.sv
rtl/bhm_bresp.sv
rtl/bhm_host_port.sv
