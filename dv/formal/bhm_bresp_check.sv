`include "bhm_assert.svh"

module bhm_bresp_check
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                alloc_valid_i,
    input logic [AXI_ID_W-1:0] alloc_id_i,
    input logic                alloc_room_o,
    input logic                retire_valid_i,
    input logic                retire_last_i,
    input logic                retire_drop_i,
    input logic [AXI_ID_W-1:0] b_id_o,
    input logic [         1:0] b_resp_o,
    input logic                b_valid_o,
    input logic                b_ready_i,

    // follow the next opened burst when none is followed
    input logic track_i
);

  logic burst_done;
  logic b_fire;

  // bursts without a response, and of those the ones whose last line has left
  logic [COUNT_W-1:0] open_q;
  logic [COUNT_W-1:0] done_q;

  // followed burst
  logic tracking_q;
  logic tracking_d;
  logic [AXI_ID_W-1:0] id_q;
  logic [AXI_ID_W-1:0] id_d;
  logic [COUNT_W-1:0] resp_ahead_q;
  logic [COUNT_W-1:0] resp_ahead_d;
  logic [COUNT_W-1:0] line_ahead_q;
  logic [COUNT_W-1:0] line_ahead_d;
  logic finished_q;
  logic finished_d;
  logic dropped_q;
  logic dropped_d;
  logic own_line;
  logic at_head;
  logic [1:0] expected_resp;

  // response held from the last cycle
  logic held_q;
  logic [AXI_ID_W-1:0] held_id_q;
  logic [1:0] held_resp_q;

  assign burst_done    = retire_valid_i && retire_last_i;
  assign b_fire        = b_valid_o && b_ready_i;
  assign own_line      = retire_valid_i && tracking_q && !finished_q && (line_ahead_q == '0);
  assign at_head       = tracking_q && (resp_ahead_q == '0);
  assign expected_resp = dropped_q ? AXI_RESP_DECERR : AXI_RESP_OKAY;

  always_comb begin
    tracking_d   = tracking_q;
    id_d         = id_q;
    resp_ahead_d = resp_ahead_q;
    line_ahead_d = line_ahead_q;
    finished_d   = finished_q;
    dropped_d    = dropped_q;
    if (tracking_q) begin
      if (own_line) begin
        dropped_d  = dropped_q || retire_drop_i;
        finished_d = retire_last_i;
      end else if (burst_done && line_ahead_q != '0) begin
        line_ahead_d = line_ahead_q - 1'b1;
      end
      if (b_fire) begin
        if (resp_ahead_q == '0) tracking_d = 1'b0;
        else resp_ahead_d = resp_ahead_q - 1'b1;
      end
    end else if (track_i && alloc_valid_i) begin
      tracking_d   = 1'b1;
      id_d         = alloc_id_i;
      resp_ahead_d = open_q - COUNT_W'(b_fire);
      line_ahead_d = open_q - done_q - COUNT_W'(burst_done);
      finished_d   = 1'b0;
      dropped_d    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      done_q       <= '0;
      tracking_q   <= 1'b0;
      id_q         <= '0;
      resp_ahead_q <= '0;
      line_ahead_q <= '0;
      finished_q   <= 1'b0;
      dropped_q    <= 1'b0;
      held_q       <= 1'b0;
      held_id_q    <= '0;
      held_resp_q  <= '0;
    end else begin
      open_q       <= open_q + COUNT_W'(alloc_valid_i) - COUNT_W'(b_fire);
      done_q       <= done_q + COUNT_W'(burst_done) - COUNT_W'(b_fire);
      tracking_q   <= tracking_d;
      id_q         <= id_d;
      resp_ahead_q <= resp_ahead_d;
      line_ahead_q <= line_ahead_d;
      finished_q   <= finished_d;
      dropped_q    <= dropped_d;
      held_q       <= b_valid_o && !b_ready_i;
      held_id_q    <= b_id_o;
      held_resp_q  <= b_resp_o;
    end
  end

  // room for 16 open bursts, and a response for every finished one
  `BHM_ASSERT(BrespRoom, alloc_room_o == (open_q != COUNT_W'(DEPTH)))
  `BHM_ASSERT(BrespValid, b_valid_o == (done_q != '0))

  // the followed burst answers in AW order, with its ID, after its last line
  `BHM_ASSERT(BrespNotEarly, !(at_head && !finished_q) || !b_valid_o)
  `BHM_ASSERT(BrespId, !(at_head && b_valid_o) || b_id_o == id_q)
  `BHM_ASSERT(BrespCode, !(at_head && b_valid_o) || b_resp_o == expected_resp)

  // a response waits unchanged for ready
  `BHM_ASSERT(BrespHeld, !held_q || (b_valid_o && b_id_o == held_id_q && b_resp_o == held_resp_q))

endmodule
