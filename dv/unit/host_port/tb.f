-f dv/unit/host_port/rtl.f
dv/unit/host_port/tb_host_port.sv
dv/formal/bhm_fifo_check.sv
dv/formal/bhm_fifo_bind.sv
