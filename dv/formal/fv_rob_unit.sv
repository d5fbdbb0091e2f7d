// the units' own assertions use forms that the prover does not read
`define SYNTHESIS
`include "fakeregfile_128x64.sv"
`include "bhm_ram_1r1w.sv"
`include "bhm_rob_wr.sv"
`include "bhm_rob.sv"
