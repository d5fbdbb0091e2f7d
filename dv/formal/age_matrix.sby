[tasks]
n4
n8

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang --no-synthesis-define -I . fv_age_matrix_unit.sv bhm_age_matrix_check.sv fv_age_matrix.sv --top fv_age_matrix -G N=4
n8: read_slang --no-synthesis-define -I . fv_age_matrix_unit.sv bhm_age_matrix_check.sv fv_age_matrix.sv --top fv_age_matrix -G N=8
prep -top fv_age_matrix

[files]
include/bhm_assert.svh
rtl/bhm_age_matrix.sv
dv/formal/bhm_age_matrix_check.sv
dv/formal/fv_age_matrix_unit.sv
dv/formal/fv_age_matrix.sv
