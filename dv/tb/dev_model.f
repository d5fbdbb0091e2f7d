dv/tb/bhm_ecc_ref_pkg.sv
dv/tb/bhm_dev_timing.sv
dv/tb/bhm_dev_store.sv
dv/tb/bhm_base_die.sv
dv/tb/bhm_dev_model.sv
