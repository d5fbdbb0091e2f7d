+incdir+include
rtl/bhm_pkg.sv
-f dv/tb/dev_model.f
dv/unit/dev_model/tb_dev_model.sv
