[tasks]
d3
d4
d8

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang --no-synthesis-define -I . bhm_fifo.sv bhm_fifo_check.sv fv_fifo.sv --top fv_fifo -G DEPTH=3
d4: read_slang --no-synthesis-define -I . bhm_fifo.sv bhm_fifo_check.sv fv_fifo.sv --top fv_fifo -G DEPTH=4
d8: read_slang --no-synthesis-define -I . bhm_fifo.sv bhm_fifo_check.sv fv_fifo.sv --top fv_fifo -G DEPTH=8
prep -top fv_fifo

[files]
include/bhm_assert.svh
rtl/bhm_fifo.sv
dv/formal/bhm_fifo_check.sv
dv/formal/fv_fifo.sv
