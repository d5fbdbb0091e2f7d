-f dv/unit/host_port/rtl.f
dv/unit/host_port/tb_host_port.sv
