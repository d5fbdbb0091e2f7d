`include "bhm_assert.svh"

module fv_fifo #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic             push_i,
    input logic [WIDTH-1:0] data_i,
    input logic             pop_i,
    input logic             track_i
);

  logic [WIDTH-1:0] data_o;
  logic full_o;
  logic empty_o;
  logic [COUNT_W-1:0] count_o;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // start in reset, and keep the unit's own rule of no push when full
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!(push_i && full_o && !clear_i));
    assume (!(pop_i && empty_o && !clear_i));
  end

  bhm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data_o),
      .full_o (full_o),
      .empty_o(empty_o),
      .count_o(count_o)
  );

  bhm_fifo_check #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data_o),
      .full_o (full_o),
      .empty_o(empty_o),
      .count_o(count_o),
      .track_i(track_i)
  );

endmodule
