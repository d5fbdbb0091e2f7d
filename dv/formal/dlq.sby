[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 16

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -I . bhm_pkg.sv fv_dlq_unit.sv bhm_dlq_check.sv fv_dlq.sv --top fv_dlq
prep -top fv_dlq

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_dlq.sv
dv/formal/bhm_dlq_check.sv
dv/formal/fv_dlq_unit.sv
dv/formal/fv_dlq.sv
