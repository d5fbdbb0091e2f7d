[tasks]
n4
n5
n16

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_rr_arb_unit.sv bhm_rr_arb_check.sv fv_rr_arb.sv --top fv_rr_arb -G N=4
n5: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_rr_arb_unit.sv bhm_rr_arb_check.sv fv_rr_arb.sv --top fv_rr_arb -G N=5
n16: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_rr_arb_unit.sv bhm_rr_arb_check.sv fv_rr_arb.sv --top fv_rr_arb -G N=16
prep -top fv_rr_arb

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_rr_arb.sv
dv/formal/bhm_rr_arb_check.sv
dv/formal/fv_rr_arb_unit.sv
dv/formal/fv_rr_arb.sv
