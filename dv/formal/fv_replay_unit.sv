// the unit's own assertions use forms that the prover does not read
`define SYNTHESIS
`include "bhm_replay.sv"
