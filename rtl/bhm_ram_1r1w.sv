`include "bhm_assert.svh"

module bhm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic [ WIDTH-1:0] wr_mask_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_COUNT = WIDTH / MACRO_WIDTH;
  localparam bit IN_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam bit WIDTH_FITS = (WIDTH % MACRO_WIDTH == 0);
  localparam bit ON_RF128 = !IN_FLOPS && WIDTH_FITS && (DEPTH == 128);
  localparam bit ON_RF64 = !IN_FLOPS && WIDTH_FITS && (DEPTH == 64);

  `BHM_ASSERT_INIT(ShapeHasMapping, IN_FLOPS || ON_RF128 || ON_RF64)

  if (IN_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
      if (rd_en_i) rd_data_o <= mem_q[rd_addr_i];
    end
  end else if (ON_RF128) begin : g_rf128
    for (genvar m = 0; m < MACRO_COUNT; m++) begin : g_macro
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o[m*MACRO_WIDTH+:MACRO_WIDTH]),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i[m*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wr_mask_i[m*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end else if (ON_RF64) begin : g_rf64
    for (genvar m = 0; m < MACRO_COUNT; m++) begin : g_macro
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o[m*MACRO_WIDTH+:MACRO_WIDTH]),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i[m*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wr_mask_i[m*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  `BHM_ASSERT(WriteAddressKnown, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `BHM_ASSERT(ReadAddressKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `BHM_ASSERT(WriteAddressInRange, wr_en_i |-> 32'(wr_addr_i) < DEPTH, clk_i, 1'b1)
  `BHM_ASSERT(ReadAddressInRange, rd_en_i |-> 32'(rd_addr_i) < DEPTH, clk_i, 1'b1)

endmodule
