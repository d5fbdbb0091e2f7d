-f dv/unit/host_port/rtl.f
dv/unit/host_port/tb_host_port.sv
dv/formal/bhm_fifo_check.sv
dv/formal/bhm_fifo_bind.sv
dv/formal/bhm_rr_arb_check.sv
dv/formal/bhm_rr_arb_bind.sv
dv/formal/bhm_bresp_check.sv
dv/formal/bhm_bresp_bind.sv
dv/formal/bhm_wdb_check.sv
dv/formal/bhm_wdb_bind.sv
