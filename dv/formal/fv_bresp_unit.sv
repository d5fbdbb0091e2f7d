// the unit's own assertions use forms that the prover does not read
`define SYNTHESIS
`include "bhm_rr_arb.sv"
`include "bhm_bresp.sv"
