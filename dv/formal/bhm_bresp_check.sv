`include "bhm_assert.svh"

module bhm_bresp_check
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned PORTS     = 3,
    parameter  int unsigned PENDING_W = 4,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           alloc_valid_i,
    input logic [AXI_ID_W-1:0]            alloc_id_i,
    input logic                           alloc_room_o,
    input logic                           split_valid_i,
    input logic                           split_last_i,
    input logic                           split_drop_i,
    input logic [   PTR_W-1:0]            split_tag_o,
    input logic [   PORTS-1:0]            retire_valid_i,
    input logic [   PORTS-1:0][PTR_W-1:0] retire_tag_i,
    input logic [AXI_ID_W-1:0]            b_id_o,
    input logic [         1:0]            b_resp_o,
    input logic                           b_valid_o,
    input logic                           b_ready_i,

    // follow the next opened burst when none is followed
    input logic track_i
);

  logic burst_split;
  logic b_fire;

  // bursts without a response, and of those the ones still being split
  logic [COUNT_W-1:0] open_q;
  logic [COUNT_W-1:0] unsplit_q;

  // Bursts are numbered in AW order modulo DEPTH. For each number the
  // checker keeps the lines split and not yet retired, whether the last line
  // has been split and whether a line was dropped, from the opening of the
  // burst on.
  logic [PTR_W-1:0] alloc_index_q;
  logic [PTR_W-1:0] split_index_q;
  logic [DEPTH-1:0][PENDING_W-1:0] lines_q;
  logic [DEPTH-1:0] last_q;
  logic [DEPTH-1:0] dropped_q;
  logic [DEPTH-1:0][PENDING_W-1:0] retiring;

  // followed burst
  logic tracking_q;
  logic [AXI_ID_W-1:0] id_q;
  logic [PTR_W-1:0] tag_q;
  logic [COUNT_W-1:0] resp_ahead_q;
  logic at_head;
  logic complete;
  logic [1:0] expected_resp;

  // response held from the last cycle
  logic held_q;
  logic [AXI_ID_W-1:0] held_id_q;
  logic [1:0] held_resp_q;

  assign burst_split   = split_valid_i && split_last_i;
  assign b_fire        = b_valid_o && b_ready_i;
  assign at_head       = tracking_q && (resp_ahead_q == '0);
  assign complete      = last_q[tag_q] && lines_q[tag_q] == '0;
  assign expected_resp = dropped_q[tag_q] ? AXI_RESP_DECERR : AXI_RESP_OKAY;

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
      open_q        <= '0;
      unsplit_q     <= '0;
      alloc_index_q <= '0;
      split_index_q <= '0;
      lines_q       <= '0;
      last_q        <= '0;
      dropped_q     <= '0;
    end else begin
      open_q        <= open_q + COUNT_W'(alloc_valid_i) - COUNT_W'(b_fire);
      unsplit_q     <= unsplit_q + COUNT_W'(alloc_valid_i) - COUNT_W'(burst_split);
      alloc_index_q <= alloc_index_q + PTR_W'(alloc_valid_i);
      split_index_q <= split_index_q + PTR_W'(burst_split);
      for (int unsigned t = 0; t < DEPTH; t++) begin
        if (alloc_valid_i && alloc_index_q == PTR_W'(t)) begin
          lines_q[t]   <= '0;
          last_q[t]    <= 1'b0;
          dropped_q[t] <= 1'b0;
        end else begin
          lines_q[t] <= lines_q[t] + PENDING_W'(split_valid_i && split_index_q == PTR_W'(t))
              - retiring[t];
          if (split_valid_i && split_index_q == PTR_W'(t)) begin
            last_q[t]    <= last_q[t] || split_last_i;
            dropped_q[t] <= dropped_q[t] || split_drop_i;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      id_q         <= '0;
      tag_q        <= '0;
      resp_ahead_q <= '0;
    end else if (tracking_q) begin
      if (b_fire) begin
        if (resp_ahead_q == '0) tracking_q <= 1'b0;
        else resp_ahead_q <= resp_ahead_q - 1'b1;
      end
    end else if (track_i && alloc_valid_i) begin
      tracking_q   <= 1'b1;
      id_q         <= alloc_id_i;
      tag_q        <= alloc_index_q;
      resp_ahead_q <= open_q - COUNT_W'(b_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_id_q   <= '0;
      held_resp_q <= '0;
    end else begin
      held_q      <= b_valid_o && !b_ready_i;
      held_id_q   <= b_id_o;
      held_resp_q <= b_resp_o;
    end
  end

  // room for DEPTH open bursts, and lines tagged with the burst being split
  `BHM_ASSERT(BrespRoom, alloc_room_o == (open_q != COUNT_W'(DEPTH)))
  `BHM_ASSERT(BrespSplitTag, !split_valid_i || split_tag_o == split_index_q)
  `BHM_ASSERT(BrespNoneOpen, !b_valid_o || open_q != '0)

  // The followed burst answers in AW order, with its ID, exactly when its
  // last line has been split and every line of it has retired, in whatever
  // order, and with DECERR exactly when one of its lines was dropped.
  `BHM_ASSERT(BrespWhenRetired, !at_head || b_valid_o == complete)
  `BHM_ASSERT(BrespId, !(at_head && b_valid_o) || b_id_o == id_q)
  `BHM_ASSERT(BrespCode, !(at_head && b_valid_o) || b_resp_o == expected_resp)

  // a response waits unchanged for ready
  `BHM_ASSERT(BrespHeld, !held_q || (b_valid_o && b_id_o == held_id_q && b_resp_o == held_resp_q))

endmodule
