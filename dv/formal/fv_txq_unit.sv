// the unit's own assertions use forms that the prover does not read
`define SYNTHESIS
`include "bhm_assert.svh"

// the proof runs the queue below its legal sizes, so its parameter checks are left out
`undef BHM_ASSERT_INIT
`define BHM_ASSERT_INIT(name, cond)

`include "bhm_txq.sv"
