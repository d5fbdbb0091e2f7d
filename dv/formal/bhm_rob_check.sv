`include "bhm_assert.svh"

module bhm_rob_check
  import bhm_pkg::*;
#(
    // follow the ID of the first allocation after reset rather than key_id_i
    parameter bit FIRST_ALLOC = 1'b1,

    localparam int unsigned BEATS_W = 9,
    localparam int unsigned OWED_W  = 16
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       alloc_valid_i,
    input logic                       alloc_ready_o,
    input logic      [  AXI_ID_W-1:0] alloc_id_i,
    input logic      [   BEATS_W-1:0] alloc_beats_i,
    input logic                       alloc_last_i,
    input logic                       alloc_decerr_i,
    input logic      [ ROB_IDX_W-1:0] alloc_idx_o,
    input logic      [    NUM_PC-1:0] line_valid_i,
    input rob_line_t [    NUM_PC-1:0] line_i,
    input logic      [  AXI_ID_W-1:0] s_axi_rid_o,
    input logic      [AXI_DATA_W-1:0] s_axi_rdata_o,
    input logic      [           1:0] s_axi_rresp_o,
    input logic                       s_axi_rlast_o,
    input logic                       s_axi_ruser_o,
    input logic                       s_axi_rvalid_o,
    input logic                       s_axi_rready_i,
    input logic      [  AXI_ID_W-1:0] key_id_i,
    input logic                       track_i
);

  logic alloc_fire;
  logic beat_fire;

  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign beat_fire  = s_axi_rvalid_o && s_axi_rready_i;

  // followed ID
  logic have_key_q;
  logic [AXI_ID_W-1:0] key_q;
  logic [AXI_ID_W-1:0] key;
  logic key_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_key_q <= 1'b0;
      key_q      <= '0;
    end else if (!have_key_q && alloc_fire) begin
      have_key_q <= 1'b1;
      key_q      <= alloc_id_i;
    end
  end

  always_comb begin
    key_valid = 1'b1;
    key       = key_id_i;
    if (FIRST_ALLOC) begin
      key_valid = have_key_q || alloc_fire;
      key       = have_key_q ? key_q : alloc_id_i;
    end
  end

  logic key_alloc;
  logic key_beat;

  assign key_alloc = key_valid && alloc_fire && alloc_id_i == key;
  assign key_beat  = key_valid && beat_fire && s_axi_rid_o == key;

  // beats of the followed ID allocated and not yet on R
  logic [OWED_W-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (key_alloc ? OWED_W'(alloc_beats_i) : '0) - OWED_W'(key_beat);
    end
  end

  // followed line
  logic tracking_q;
  logic [OWED_W-1:0] ahead_q;
  logic [ROB_IDX_W-1:0] idx_q;
  logic [BEATS_W-1:0] beats_q;
  logic [BEATS_W-1:0] sent_q;
  logic last_q;
  logic decerr_q;
  logic arrived_q;
  logic poison_q;
  logic [AXI_DATA_W-1:0] data_q;
  logic [NUM_PC-1:0] own_line;
  logic own_beat;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_own
    assign own_line[pc] = tracking_q && !arrived_q && line_valid_i[pc] &&
        line_i[pc].rob_idx == idx_q;
  end

  assign own_beat = tracking_q && ahead_q == '0 && key_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      idx_q      <= '0;
      beats_q    <= '0;
      sent_q     <= '0;
      last_q     <= 1'b0;
      decerr_q   <= 1'b0;
      arrived_q  <= 1'b0;
      poison_q   <= 1'b0;
      data_q     <= '0;
    end else if (tracking_q) begin
      if (key_beat && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
      if (own_beat) begin
        sent_q <= sent_q + 1'b1;
        if (sent_q + 1'b1 == beats_q) tracking_q <= 1'b0;
      end
      for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
        if (own_line[pc]) begin
          arrived_q <= 1'b1;
          poison_q  <= line_i[pc].poison;
          data_q    <= line_i[pc].data;
        end
      end
    end else if (track_i && key_alloc) begin
      tracking_q <= 1'b1;
      ahead_q    <= owed_q - OWED_W'(key_beat);
      idx_q      <= alloc_idx_o;
      beats_q    <= alloc_beats_i;
      sent_q     <= '0;
      last_q     <= alloc_last_i;
      decerr_q   <= alloc_decerr_i;
      arrived_q  <= alloc_decerr_i;
      poison_q   <= 1'b0;
      data_q     <= '0;
    end
  end

  // expected beat of the followed line
  logic at_line;
  logic [1:0] expected_resp;

  assign at_line = tracking_q && ahead_q == '0 && s_axi_rvalid_o && s_axi_rid_o == key;

  always_comb begin
    expected_resp = AXI_RESP_OKAY;
    if (decerr_q) expected_resp = AXI_RESP_DECERR;
    else if (poison_q) expected_resp = AXI_RESP_SLVERR;
  end

  // response held from the last cycle
  logic held_q;
  logic [AXI_ID_W-1:0] held_id_q;
  logic [AXI_DATA_W-1:0] held_data_q;
  logic [3:0] held_side_q;
  logic same_beat;

  assign same_beat = s_axi_rid_o == held_id_q && s_axi_rdata_o == held_data_q &&
      {s_axi_rresp_o, s_axi_rlast_o, s_axi_ruser_o} == held_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_id_q   <= '0;
      held_data_q <= '0;
      held_side_q <= '0;
    end else begin
      held_q      <= s_axi_rvalid_o && !s_axi_rready_i;
      held_id_q   <= s_axi_rid_o;
      held_data_q <= s_axi_rdata_o;
      held_side_q <= {s_axi_rresp_o, s_axi_rlast_o, s_axi_ruser_o};
    end
  end

  // no beat of an ID beyond the beats allocated to it
  `BHM_ASSERT(RobBeatOwed, !(key_valid && s_axi_rvalid_o && s_axi_rid_o == key) || owed_q != '0)

  // the followed line leaves in allocation order within its ID, after its data, whole
  `BHM_ASSERT(RobLineArrived, !at_line || arrived_q)
  `BHM_ASSERT(RobLineData, !at_line || s_axi_rdata_o == data_q)
  `BHM_ASSERT(RobLineResp, !at_line || s_axi_rresp_o == expected_resp)
  `BHM_ASSERT(RobLinePoison, !at_line || s_axi_ruser_o == (poison_q && !decerr_q))
  `BHM_ASSERT(RobLineLast, !at_line || s_axi_rlast_o == (last_q && sent_q + 1'b1 == beats_q))
  `BHM_ASSERT(
      RobLineWhole,
      !(tracking_q && ahead_q == '0 && sent_q != '0 && s_axi_rvalid_o) || s_axi_rid_o == key)

  // a beat waits unchanged for ready
  `BHM_ASSERT(RobHeld, !held_q || (s_axi_rvalid_o && same_beat))

endmodule
