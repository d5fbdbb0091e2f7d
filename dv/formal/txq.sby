[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -I . bhm_pkg.sv fv_age_matrix_unit.sv fv_txq_unit.sv bhm_txq_check.sv fv_txq.sv --top fv_txq
prep -top fv_txq

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_age_matrix.sv
rtl/bhm_txq.sv
dv/formal/bhm_txq_check.sv
dv/formal/fv_age_matrix_unit.sv
dv/formal/fv_txq_unit.sv
dv/formal/fv_txq.sv
