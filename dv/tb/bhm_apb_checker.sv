`include "bhm_assert.svh"

module bhm_apb_checker
  import bhm_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_i,
    input logic [          31:0] prdata_i,
    input logic                  pslverr_i
);

  logic access;
  assign access = psel_i && penable_i;

  // requester side
  `BHM_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `BHM_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `BHM_ASSERT(ApbHoldUntilReady, access && !pready_i |=> access && $stable
                                 ({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `BHM_ASSERT(ApbNoReadStrobes, psel_i && !pwrite_i |-> pstrb_i == '0)
  `BHM_ASSERT_KNOWN(ApbSelectKnown, {psel_i, penable_i})

  // completer side
  `BHM_ASSERT_KNOWN(ApbReadyKnown, access ? pready_i : 1'b0)
  `BHM_ASSERT_KNOWN(ApbReadDataKnown,
                    (access && pready_i && !pwrite_i) ? {prdata_i, pslverr_i} : '0)
  `BHM_ASSERT_KNOWN(ApbErrorKnown, (access && pready_i) ? pslverr_i : 1'b0)

  // ready is held low through reset, so no transfer completes then
  ApbReadyLowInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_i)
  else $error("%m: pready high during reset");

  `BHM_COVER(ApbWaitState, access && !pready_i)
  `BHM_COVER(ApbSlaveError, access && pready_i && pslverr_i)

endmodule
