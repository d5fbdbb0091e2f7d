`include "bhm_assert.svh"

module fv_bresp
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned PORTS     = 3,
    parameter  int unsigned PENDING_W = 2,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           alloc_valid_i,
    input logic [AXI_ID_W-1:0]            alloc_id_i,
    input logic                           split_valid_i,
    input logic                           split_last_i,
    input logic                           split_drop_i,
    input logic [   PORTS-1:0]            retire_valid_i,
    input logic [   PORTS-1:0][PTR_W-1:0] retire_tag_i,
    input logic                           b_ready_i,
    input logic                           track_i
);

  logic alloc_room_o;
  logic [PTR_W-1:0] split_tag_o;
  logic [AXI_ID_W-1:0] b_id_o;
  logic [1:0] b_resp_o;
  logic b_valid_o;
  logic started_q = 1'b0;

  // bursts opened whose last line has not been split, and lines of each
  // table entry between the split and their retirement, cleared when the
  // entry opens
  logic [COUNT_W-1:0] unsplit_q;
  logic [DEPTH-1:0][PENDING_W-1:0] lines_q;
  logic [DEPTH-1:0][PENDING_W-1:0] retiring;
  logic [PTR_W-1:0] alloc_index_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    for (int unsigned t = 0; t < DEPTH; t++) begin
      retiring[t] = '0;
      for (int unsigned k = 0; k < PORTS; k++) begin
        retiring[t] += PENDING_W'(retire_valid_i[k] && retire_tag_i[k] == PTR_W'(t));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsplit_q     <= '0;
      lines_q       <= '0;
      alloc_index_q <= '0;
    end else begin
      unsplit_q <= unsplit_q + COUNT_W'(alloc_valid_i) - COUNT_W'(split_valid_i && split_last_i);
      for (int unsigned t = 0; t < DEPTH; t++) begin
        lines_q[t] <= lines_q[t] + PENDING_W'(split_valid_i && split_tag_o == PTR_W'(t))
            - retiring[t];
        if (alloc_valid_i && alloc_index_q == PTR_W'(t)) lines_q[t] <= '0;
      end
      alloc_index_q <= alloc_index_q + PTR_W'(alloc_valid_i);
    end
  end

  // A burst opens only with room, its lines are split after it has opened,
  // and a line retires once, in any order, after its split. The lines of
  // one entry stay below the counter's range.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!alloc_valid_i || alloc_room_o);
    assume (!split_valid_i || unsplit_q != '0);
    assume (!split_valid_i || lines_q[split_tag_o] != '1);
    for (int unsigned t = 0; t < DEPTH; t++) assume (retiring[t] <= lines_q[t]);
  end

  bhm_bresp #(
      .DEPTH    (DEPTH),
      .PORTS    (PORTS),
      .PENDING_W(PENDING_W)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_room_o  (alloc_room_o),
      .split_valid_i (split_valid_i),
      .split_last_i  (split_last_i),
      .split_drop_i  (split_drop_i),
      .split_tag_o   (split_tag_o),
      .retire_valid_i(retire_valid_i),
      .retire_tag_i  (retire_tag_i),
      .b_id_o        (b_id_o),
      .b_resp_o      (b_resp_o),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i)
  );

  bhm_bresp_check #(
      .DEPTH    (DEPTH),
      .PORTS    (PORTS),
      .PENDING_W(PENDING_W)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_room_o  (alloc_room_o),
      .split_valid_i (split_valid_i),
      .split_last_i  (split_last_i),
      .split_drop_i  (split_drop_i),
      .split_tag_o   (split_tag_o),
      .retire_valid_i(retire_valid_i),
      .retire_tag_i  (retire_tag_i),
      .b_id_o        (b_id_o),
      .b_resp_o      (b_resp_o),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i),
      .track_i       (track_i)
  );

endmodule
