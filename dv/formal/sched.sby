[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -I . bhm_pkg.sv fv_rr_arb_unit.sv fv_age_matrix_unit.sv fv_sched_unit.sv bhm_sched_check.sv bhm_sched_bind.sv fv_sched.sv --top fv_sched
prep -top fv_sched

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_rr_arb.sv
rtl/bhm_age_matrix.sv
rtl/bhm_sched_stage1.sv
rtl/bhm_sched.sv
dv/formal/bhm_sched_check.sv
dv/formal/bhm_sched_bind.sv
dv/formal/fv_rr_arb_unit.sv
dv/formal/fv_age_matrix_unit.sv
dv/formal/fv_sched_unit.sv
dv/formal/fv_sched.sv
