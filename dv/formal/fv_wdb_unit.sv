// the unit's own assertions use forms that the prover does not read
`define SYNTHESIS
`include "bhm_rr_arb.sv"
`include "fakeregfile_64x64.sv"
`include "bhm_ram_1r1w.sv"
`include "bhm_wdb.sv"
