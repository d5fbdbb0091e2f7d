rtl/bhm_pkg.sv
rtl/bhm_errlog.sv
rtl/bhm_scrub.sv
