[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 9

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -I . bhm_pkg.sv fv_rr_arb_unit.sv fv_rob_unit.sv bhm_rob_check.sv fv_rob.sv --top fv_rob
prep -top fv_rob

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/bhm_rr_arb.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_rob_wr.sv
rtl/bhm_rob.sv
dv/formal/bhm_rob_check.sv
dv/formal/fv_rr_arb_unit.sv
dv/formal/fv_rob_unit.sv
dv/formal/fv_rob.sv
