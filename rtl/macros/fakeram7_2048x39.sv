`include "bhm_assert.svh"

module fakeram7_2048x39 #(
    localparam int unsigned WORDS  = 2048,
    localparam int unsigned ADDR_W = 11,
    localparam int unsigned BITS   = 39
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem_q[WORDS];

  // the read port keeps its last word while the macro is not enabled; a write leaves
  // it undefined, so nothing may rely on the output after a write
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
        rd_out <= {BITS{1'bx}};
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

  `BHM_ASSERT(EnableKnown, !$isunknown(ce_in), clk, 1'b1)
  `BHM_ASSERT(WriteEnableKnown, ce_in |-> !$isunknown(we_in), clk, 1'b1)
  `BHM_ASSERT(AddressKnown, ce_in |-> !$isunknown(addr_in), clk, 1'b1)

endmodule
