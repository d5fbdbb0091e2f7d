`include "bhm_assert.svh"

module bhm_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 39,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_COUNT = DEPTH / MACRO_WORDS;
  localparam bit IN_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam bit ON_RAM2048 = !IN_FLOPS && (WIDTH == MACRO_WIDTH) && (DEPTH % MACRO_WORDS == 0) &&
      (DEPTH == (1 << ADDR_W));

  `BHM_ASSERT_INIT(ShapeHasMapping, IN_FLOPS || ON_RAM2048)

  if (IN_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) mem_q[addr_i] <= wr_data_i;
      if (en_i && !we_i) rd_data_o <= mem_q[addr_i];
    end
  end else if (ON_RAM2048) begin : g_ram2048
    localparam int unsigned SEL_W = (MACRO_COUNT > 1) ? $clog2(MACRO_COUNT) : 1;

    logic [MACRO_COUNT-1:0][WIDTH-1:0] macro_data;
    logic [MACRO_COUNT-1:0]            macro_en;

    if (MACRO_COUNT > 1) begin : g_select
      logic [SEL_W-1:0] sel;
      logic [SEL_W-1:0] read_sel_q;

      assign sel = addr_i[ADDR_W-1:MACRO_ADDR_W];

      always_comb begin
        for (int unsigned m = 0; m < MACRO_COUNT; m++) begin
          macro_en[m] = en_i && (sel == SEL_W'(m));
        end
      end

      // output select follows the last read
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) read_sel_q <= sel;
      end

      assign rd_data_o = macro_data[read_sel_q];
    end else begin : g_single
      assign macro_en  = en_i;
      assign rd_data_o = macro_data[0];
    end

    for (genvar m = 0; m < MACRO_COUNT; m++) begin : g_macro
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (macro_en[m]),
          .we_in  (we_i),
          .addr_in(addr_i[MACRO_ADDR_W-1:0]),
          .wd_in  (wr_data_i),
          .rd_out (macro_data[m])
      );
    end
  end

  `BHM_ASSERT(EnableKnown, !$isunknown(en_i), clk_i, 1'b1)
  `BHM_ASSERT(AddressKnown, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `BHM_ASSERT(AddressInRange, en_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
