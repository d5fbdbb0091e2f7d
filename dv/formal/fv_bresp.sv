`include "bhm_assert.svh"

module fv_bresp
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                alloc_valid_i,
    input logic [AXI_ID_W-1:0] alloc_id_i,
    input logic                retire_valid_i,
    input logic                retire_last_i,
    input logic                retire_drop_i,
    input logic                b_ready_i,
    input logic                track_i
);

  logic alloc_room_o;
  logic [AXI_ID_W-1:0] b_id_o;
  logic [1:0] b_resp_o;
  logic b_valid_o;
  logic started_q = 1'b0;

  // bursts opened whose last line has not left
  logic [COUNT_W-1:0] unfinished_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfinished_q <= '0;
    end else begin
      unfinished_q <= unfinished_q + COUNT_W'(alloc_valid_i)
          - COUNT_W'(retire_valid_i && retire_last_i);
    end
  end

  // a burst opens only with room, and its lines leave after it has opened
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!alloc_valid_i || alloc_room_o);
    assume (!retire_valid_i || unfinished_q != '0);
  end

  bhm_bresp #(
      .DEPTH(DEPTH)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_room_o  (alloc_room_o),
      .retire_valid_i(retire_valid_i),
      .retire_last_i (retire_last_i),
      .retire_drop_i (retire_drop_i),
      .b_id_o        (b_id_o),
      .b_resp_o      (b_resp_o),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i)
  );

  bhm_bresp_check #(
      .DEPTH(DEPTH)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_room_o  (alloc_room_o),
      .retire_valid_i(retire_valid_i),
      .retire_last_i (retire_last_i),
      .retire_drop_i (retire_drop_i),
      .b_id_o        (b_id_o),
      .b_resp_o      (b_resp_o),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i),
      .track_i       (track_i)
  );

endmodule
