[tasks]
b8

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -I . bhm_pkg.sv fv_timing_unit.sv bhm_timing_check.sv flight_register.sv fv_timing.sv --top fv_timing -G NUM_BANKS=8
prep -top fv_timing

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_timing_timer.sv
rtl/bhm_timing.sv
dv/formal/bhm_timing_check.sv
dv/formal/fv_timing_unit.sv
dv/unit/refresh/flight_register.sv
dv/formal/fv_timing.sv
