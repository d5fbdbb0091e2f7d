`include "bhm_assert.svh"

module fakeregfile_128x64 #(
    localparam int unsigned WORDS  = 128,
    localparam int unsigned ADDR_W = 7,
    localparam int unsigned BITS   = 64
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem_q[WORDS];
  logic [BITS-1:0] collision;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // the macro leaves a read of a word in the cycle it is written undefined, so the
  // written bits read as x; the check assumes rclk and wclk are one clock
  assign collision = (wen_in && waddr_in == raddr_in) ? wmask_in : '0;

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in] ^ (collision & {BITS{1'bx}});
  end

  `BHM_ASSERT(ReadAddressKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)
  `BHM_ASSERT(WriteAddressKnown, wen_in |-> !$isunknown(waddr_in), wclk, 1'b1)
  `BHM_ASSERT(WriteMaskKnown, wen_in |-> !$isunknown(wmask_in), wclk, 1'b1)

endmodule
