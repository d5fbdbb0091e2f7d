[tasks]
bmc
d8
full

[options]
bmc: mode bmc
bmc: depth 16
d8: mode bmc
d8: depth 14
full: mode cover
full: depth 12

[engines]
bmc: smtbmc bitwuzla
d8: abc bmc3
full: smtbmc bitwuzla

[script]
bmc: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_dlq_unit.sv bhm_dlq_check.sv fv_dlq.sv --top fv_dlq
d8: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_dlq_unit.sv bhm_dlq_check.sv fv_dlq.sv --top fv_dlq -G DEPTH=8 -G OFFER=0
full: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_dlq_unit.sv bhm_dlq_check.sv fv_dlq.sv --top fv_dlq -G DEPTH=8
prep -top fv_dlq

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_dlq.sv
dv/formal/bhm_dlq_check.sv
dv/formal/fv_dlq_unit.sv
dv/formal/fv_dlq.sv
