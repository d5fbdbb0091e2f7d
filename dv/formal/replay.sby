[tasks]
bmc
two
cover

[options]
bmc: mode bmc
bmc: depth 13
two: mode bmc
two: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
two: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_replay_unit.sv bhm_replay_check.sv fv_replay.sv --top fv_replay -G PIPE=1
two: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_replay_unit.sv bhm_replay_check.sv fv_replay.sv --top fv_replay -G PIPE=1 -G MAX_ERRORS=2
cover: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_replay_unit.sv bhm_replay_check.sv fv_replay.sv --top fv_replay -G PIPE=1 -G MAX_ERRORS=2
prep -top fv_replay

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_replay.sv
dv/formal/bhm_replay_check.sv
dv/formal/fv_replay_unit.sv
dv/formal/fv_replay.sv
