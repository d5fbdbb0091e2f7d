[tasks]
d4

[options]
mode prove

[engines]
abc pdr

[script]
d4: read_slang --no-synthesis-define -I . bhm_pkg.sv fv_wdb_unit.sv bhm_wdb_check.sv fv_wdb.sv --top fv_wdb -G DEPTH=4
prep -top fv_wdb

[files]
include/bhm_assert.svh
rtl/bhm_pkg.sv
rtl/bhm_rr_arb.sv
rtl/macros/fakeregfile_64x64.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_wdb.sv
dv/formal/bhm_wdb_check.sv
dv/formal/fv_wdb_unit.sv
dv/formal/fv_wdb.sv
