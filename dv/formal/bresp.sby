[tasks]
d4
d8

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
d4: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_bresp_unit.sv bhm_bresp_check.sv fv_bresp.sv --top fv_bresp -G DEPTH=4 -G PENDING_W=2
d8: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_bresp_unit.sv bhm_bresp_check.sv fv_bresp.sv --top fv_bresp -G DEPTH=8 -G PENDING_W=2
prep -top fv_bresp

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_rr_arb.sv
rtl/bhm_bresp.sv
dv/formal/bhm_bresp_check.sv
dv/formal/fv_bresp_unit.sv
dv/formal/fv_bresp.sv
