[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -I . bhm_pkg.sv fv_replay_unit.sv bhm_replay_check.sv fv_replay.sv --top fv_replay -G PIPE=1
prep -top fv_replay

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_replay.sv
dv/formal/bhm_replay_check.sv
dv/formal/fv_replay_unit.sv
dv/formal/fv_replay.sv
