`include "bhm_assert.svh"

module bhm_bresp
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned PORTS     = 3,
    parameter  int unsigned PENDING_W = 4,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // one entry per accepted AW burst
    input  logic                alloc_valid_i,
    input  logic [AXI_ID_W-1:0] alloc_id_i,
    output logic                alloc_room_o,

    // write lines leave the splitter in AW order and take the tag of their burst
    input  logic             split_valid_i,
    input  logic             split_last_i,
    input  logic             split_drop_i,
    output logic [PTR_W-1:0] split_tag_o,

    // write lines retire in any order, queued, dropped or empty
    input logic [PORTS-1:0]            retire_valid_i,
    input logic [PORTS-1:0][PTR_W-1:0] retire_tag_i,

    // AXI write response
    output logic [AXI_ID_W-1:0] b_id_o,
    output logic [         1:0] b_resp_o,
    output logic                b_valid_o,
    input  logic                b_ready_i
);

  localparam int unsigned RETIRE_W = $clog2(PORTS + 1);

  `BHM_ASSERT_INIT(DepthPowerOfTwo, DEPTH == 2 ** PTR_W)
  `BHM_ASSERT_INIT(PendingHoldsPorts, PORTS < 2 ** PENDING_W)

  logic [DEPTH-1:0][AXI_ID_W-1:0] id_q;

  // burst state
  logic [DEPTH-1:0][PENDING_W-1:0] pending_q;
  logic [DEPTH-1:0][PENDING_W-1:0] pending_d;
  logic [DEPTH-1:0] split_done_q;
  logic [DEPTH-1:0] split_done_d;
  logic [DEPTH-1:0] error_q;
  logic [DEPTH-1:0] error_d;
  logic [DEPTH-1:0] done_q;
  logic [DEPTH-1:0] done_d;
  logic [DEPTH-1:0] split_hit;
  logic [DEPTH-1:0][RETIRE_W-1:0] retire_count;

  // pointers and counts
  logic [PTR_W-1:0] alloc_ptr_q;
  logic [PTR_W-1:0] split_ptr_q;
  logic [PTR_W-1:0] resp_ptr_q;
  logic [COUNT_W-1:0] open_count_q;
  logic [COUNT_W-1:0] unsplit_count_q;
  logic burst_split;
  logic b_fire;

  assign alloc_room_o = (open_count_q != COUNT_W'(DEPTH));
  assign burst_split  = split_valid_i && split_last_i;
  assign b_fire       = b_valid_o && b_ready_i;
  assign split_tag_o  = split_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q     <= '0;
      split_ptr_q     <= '0;
      resp_ptr_q      <= '0;
      open_count_q    <= '0;
      unsplit_count_q <= '0;
    end else begin
      if (alloc_valid_i) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (burst_split) split_ptr_q <= split_ptr_q + 1'b1;
      if (b_fire) resp_ptr_q <= resp_ptr_q + 1'b1;
      open_count_q <= open_count_q + COUNT_W'(alloc_valid_i) - COUNT_W'(b_fire);
      unsplit_count_q <= unsplit_count_q + COUNT_W'(alloc_valid_i) - COUNT_W'(burst_split);
    end
  end

  // lines of each burst between the splitter and retirement
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      split_hit[e]    = split_valid_i && split_ptr_q == PTR_W'(e);
      retire_count[e] = '0;
      for (int unsigned k = 0; k < PORTS; k++) begin
        retire_count[e] += RETIRE_W'(retire_valid_i[k] && retire_tag_i[k] == PTR_W'(e));
      end
    end
  end

  // A burst is answered once its last line has left the splitter and none
  // of its lines is still pending. The flag is registered from the next
  // state so that the response leaves a flop.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      pending_d[e]    = pending_q[e] + PENDING_W'(split_hit[e]) - PENDING_W'(retire_count[e]);
      split_done_d[e] = split_done_q[e] || (split_hit[e] && split_last_i);
      error_d[e]      = error_q[e] || (split_hit[e] && split_drop_i);
      if (alloc_valid_i && alloc_ptr_q == PTR_W'(e)) begin
        pending_d[e]    = '0;
        split_done_d[e] = 1'b0;
        error_d[e]      = 1'b0;
      end
      if (b_fire && resp_ptr_q == PTR_W'(e)) split_done_d[e] = 1'b0;
      done_d[e] = split_done_d[e] && pending_d[e] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      split_done_q <= '0;
      error_q      <= '0;
      done_q       <= '0;
    end else begin
      pending_q    <= pending_d;
      split_done_q <= split_done_d;
      error_q      <= error_d;
      done_q       <= done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) id_q[alloc_ptr_q] <= alloc_id_i;
  end

  assign b_valid_o = done_q[resp_ptr_q];
  assign b_id_o    = id_q[resp_ptr_q];
  assign b_resp_o  = error_q[resp_ptr_q] ? AXI_RESP_DECERR : AXI_RESP_OKAY;

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    `BHM_ASSERT(NoRetireBeforeSplit, 32'(retire_count[e]) <= 32'(pending_q[e]))
    `BHM_ASSERT(PendingNoWrap, split_hit[e] |-> pending_q[e] != '1)
    `BHM_ASSERT(NoSplitAfterLast, split_hit[e] |-> !split_done_q[e])
  end

  `BHM_ASSERT(AllocHasRoom, alloc_valid_i |-> alloc_room_o)
  `BHM_ASSERT(SplitOpenBurst, split_valid_i |-> unsplit_count_q != '0)
  `BHM_ASSERT(UnsplitWithinOpen, unsplit_count_q <= open_count_q)
  `BHM_ASSERT(BOnlyWhenRetired,
              b_valid_o |-> split_done_q[resp_ptr_q] && pending_q[resp_ptr_q] == '0)
  `BHM_ASSERT(BValidHeld, b_valid_o && !b_ready_i |=> b_valid_o)
  `BHM_ASSERT(BPayloadStable, b_valid_o && !b_ready_i |=> $stable({b_id_o, b_resp_o}))
  `BHM_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `BHM_ASSERT_KNOWN(BPayloadKnown, b_valid_o ? {b_id_o, b_resp_o} : '0)
  `BHM_COVER(LinesRetireTogether, retire_count[resp_ptr_q] > RETIRE_W'(1))
  `BHM_COVER(RetireBeforeOlder, retire_valid_i[0] && retire_tag_i[0] != resp_ptr_q)

endmodule
