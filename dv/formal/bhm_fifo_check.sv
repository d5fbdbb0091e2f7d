`include "bhm_assert.svh"

module bhm_fifo_check #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               push_i,
    input logic [  WIDTH-1:0] data_i,
    input logic               pop_i,
    input logic [  WIDTH-1:0] data_o,
    input logic               full_o,
    input logic               empty_o,
    input logic [COUNT_W-1:0] count_o,

    // follow the next pushed entry when nothing is followed
    input logic track_i
);

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic push;
  logic pop;

  // followed entry and the entries ahead of it
  logic tracking_q;
  logic tracking_d;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] ahead_d;
  logic [WIDTH-1:0] token_q;
  logic [WIDTH-1:0] token_d;

  assign push = push_i && !clear_i && (count_q != COUNT_W'(DEPTH));
  assign pop  = pop_i && !clear_i && (count_q != '0);

  always_comb begin
    count_d    = count_q + COUNT_W'(push) - COUNT_W'(pop);
    tracking_d = tracking_q;
    ahead_d    = ahead_q;
    token_d    = token_q;
    if (tracking_q && pop) begin
      if (ahead_q == '0) tracking_d = 1'b0;
      else ahead_d = ahead_q - 1'b1;
    end
    if (!tracking_q && track_i && push) begin
      tracking_d = 1'b1;
      ahead_d    = count_q - COUNT_W'(pop);
      token_d    = data_i;
    end
    if (clear_i) begin
      count_d    = '0;
      tracking_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      token_q    <= '0;
    end else begin
      count_q    <= count_d;
      tracking_q <= tracking_d;
      ahead_q    <= ahead_d;
      token_q    <= token_d;
    end
  end

  // occupancy
  `BHM_ASSERT(FifoCount, count_o == count_q)
  `BHM_ASSERT(FifoFull, full_o == (count_q == COUNT_W'(DEPTH)))
  `BHM_ASSERT(FifoEmpty, empty_o == (count_q == '0))

  // the followed entry is at the head once every older entry has left
  `BHM_ASSERT(FifoOrder, !(tracking_q && ahead_q == '0) || data_o == token_q)

  `BHM_COVER(FifoTokenOut, tracking_q && ahead_q == '0 && pop && count_q == COUNT_W'(DEPTH))

endmodule
