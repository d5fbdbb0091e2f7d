`include "bhm_assert.svh"

module bhm_axi_checker
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [  AXI_ID_W-1:0] awid_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic [           2:0] awsize_i,
    input logic [           1:0] awburst_i,
    input logic                  awlock_i,
    input logic                  awvalid_i,
    input logic                  awready_i,

    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [AXI_STRB_W-1:0] wstrb_i,
    input logic                  wlast_i,
    input logic                  wvalid_i,
    input logic                  wready_i,

    input logic [AXI_ID_W-1:0] bid_i,
    input logic [         1:0] bresp_i,
    input logic                bvalid_i,
    input logic                bready_i,

    input logic [  AXI_ID_W-1:0] arid_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic [           7:0] arlen_i,
    input logic [           2:0] arsize_i,
    input logic [           1:0] arburst_i,
    input logic                  arlock_i,
    input logic                  arvalid_i,
    input logic                  arready_i,

    input logic [  AXI_ID_W-1:0] rid_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  ruser_i,
    input logic                  rvalid_i,
    input logic                  rready_i
);

  localparam int unsigned MAX_SIZE = 6;

  logic [AXI_ID_W+AXI_ADDR_W+13:0] aw_payload;
  logic [AXI_ID_W+AXI_ADDR_W+13:0] ar_payload;
  assign aw_payload = {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i};
  assign ar_payload = {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i};

  // master side: valid held with a stable payload until ready
  `BHM_ASSERT(AwHold, awvalid_i && !awready_i |=> awvalid_i && $stable(aw_payload))
  `BHM_ASSERT(WHold, wvalid_i && !wready_i |=> wvalid_i && $stable({wdata_i, wstrb_i, wlast_i}))
  `BHM_ASSERT(ArHold, arvalid_i && !arready_i |=> arvalid_i && $stable(ar_payload))
  `BHM_ASSERT_KNOWN(MasterValidKnown, {awvalid_i, wvalid_i, arvalid_i, bready_i, rready_i})
  `BHM_ASSERT_KNOWN(AwKnown, awvalid_i ? aw_payload : '0)
  `BHM_ASSERT_KNOWN(ArKnown, arvalid_i ? ar_payload : '0)
  `BHM_ASSERT_KNOWN(WKnown, wvalid_i ? {wstrb_i, wlast_i} : '0)
  `BHM_ASSERT(AwSizeLegal, awvalid_i |-> awsize_i <= MAX_SIZE && awburst_i != 2'b11)
  `BHM_ASSERT(ArSizeLegal, arvalid_i |-> arsize_i <= MAX_SIZE && arburst_i != 2'b11)

  // slave side
  `BHM_ASSERT(BHold, bvalid_i && !bready_i |=> bvalid_i && $stable({bid_i, bresp_i}))
  `BHM_ASSERT(RHold, rvalid_i && !rready_i |=> rvalid_i && $stable
                     ({rid_i, rdata_i, rresp_i, rlast_i, ruser_i}))
  `BHM_ASSERT_KNOWN(SlaveReadyKnown, {awready_i, wready_i, arready_i, bvalid_i, rvalid_i})
  `BHM_ASSERT_KNOWN(BKnown, bvalid_i ? {bid_i, bresp_i} : '0)
  `BHM_ASSERT_KNOWN(RKnown, rvalid_i ? {rid_i, rdata_i, rresp_i, rlast_i, ruser_i} : '0)
  `BHM_ASSERT(NoExokayB, bvalid_i |-> bresp_i != AXI_RESP_EXOKAY)
  `BHM_ASSERT(NoExokayR, rvalid_i |-> rresp_i != AXI_RESP_EXOKAY)
  `BHM_ASSERT(PoisonOnlyWithSlverr, rvalid_i && ruser_i |-> rresp_i == AXI_RESP_SLVERR)
  `BHM_ASSERT(DecerrZeroData, rvalid_i && rresp_i == AXI_RESP_DECERR |-> rdata_i == '0)

  // nothing is accepted or answered while reset is asserted
  AxiQuietInReset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !awready_i && !wready_i && !arready_i && !bvalid_i && !rvalid_i)
  else $error("%m: AXI ready or response valid high during reset");

  MasterQuietInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !awvalid_i && !wvalid_i && !arvalid_i)
  else $error("%m: AXI request valid high during reset");

  `BHM_COVER(AwStall, awvalid_i && !awready_i)
  `BHM_COVER(WStall, wvalid_i && !wready_i)
  `BHM_COVER(ArStall, arvalid_i && !arready_i)
  `BHM_COVER(RStall, rvalid_i && !rready_i)
  `BHM_COVER(BStall, bvalid_i && !bready_i)
  `BHM_COVER(ReadDecerr, rvalid_i && rready_i && rresp_i == AXI_RESP_DECERR)
  `BHM_COVER(WriteDecerr, bvalid_i && bready_i && bresp_i == AXI_RESP_DECERR)
  `BHM_COVER(ExclusiveRead, arvalid_i && arready_i && arlock_i)
  `BHM_COVER(WBeforeAw, wvalid_i && wready_i && !awvalid_i)

endmodule
