-f dv/unit/regs/rtl.f
dv/unit/regs/tb_regs.sv
