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
  `BHM_ASSERT_INIT(DepthFitsLowest, DEPTH <= LOWEST_W)
  `BHM_ASSERT_INIT(PendingHoldsPorts, PORTS < 2 ** PENDING_W)

  logic [DEPTH-1:0][AXI_ID_W-1:0] id_q;

  // burst state
  logic [DEPTH-1:0] open_q;
  logic [DEPTH-1:0] open_d;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_d;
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
  logic lines_together;

  // free entry and the open entries of the new burst's ID
  logic [DEPTH-1:0] alloc_onehot;
  logic [PTR_W-1:0] alloc_tag;
  logic [DEPTH-1:0] same_id;

  // tags of bursts not fully split, in AW order
  logic [DEPTH-1:0][PTR_W-1:0] order_q;
  logic [PTR_W-1:0] order_write_q;
  logic [PTR_W-1:0] order_read_q;
  logic [COUNT_W-1:0] unsplit_count_q;
  logic burst_split;

  // response register
  logic b_valid_q;
  logic [PTR_W-1:0] b_tag_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic [DEPTH-1:0] b_shown;
  logic [DEPTH-1:0] b_fired;
  logic b_load;
  logic [DEPTH-1:0] ready;
  logic [DEPTH-1:0] pick;
  logic [PTR_W-1:0] pick_tag;
  logic pick_valid;
  logic [AXI_ID_W-1:0] pick_id;
  logic pick_error;

  assign alloc_room_o = (open_q != '1);
  assign alloc_onehot = DEPTH'(lowest_onehot(LOWEST_W'(~open_q)));
  assign burst_split  = split_valid_i && split_last_i;
  assign split_tag_o  = order_q[order_read_q];

  always_comb begin
    alloc_tag = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      alloc_tag  = alloc_tag | (alloc_onehot[e] ? PTR_W'(e) : '0);
      same_id[e] = open_q[e] && id_q[e] == alloc_id_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_write_q   <= '0;
      order_read_q    <= '0;
      unsplit_count_q <= '0;
    end else begin
      if (alloc_valid_i) order_write_q <= order_write_q + 1'b1;
      if (burst_split) order_read_q <= order_read_q + 1'b1;
      unsplit_count_q <= unsplit_count_q + COUNT_W'(alloc_valid_i) - COUNT_W'(burst_split);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      order_q[order_write_q] <= alloc_tag;
      id_q[alloc_tag]        <= alloc_id_i;
    end
  end

  // lines of each burst between the splitter and retirement
  always_comb begin
    lines_together = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      split_hit[e]    = split_valid_i && split_tag_o == PTR_W'(e);
      retire_count[e] = '0;
      for (int unsigned k = 0; k < PORTS; k++) begin
        retire_count[e] += RETIRE_W'(retire_valid_i[k] && retire_tag_i[k] == PTR_W'(e));
      end
      lines_together = lines_together || retire_count[e] > RETIRE_W'(1);
    end
  end

  // A burst is finished once its last line has left the splitter and none
  // of its lines is still pending. Each entry keeps the open entries of its
  // ID that were opened before it, and it may answer once none is left.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      open_d[e]       = open_q[e] && !b_fired[e];
      older_d[e]      = older_q[e] & ~b_fired;
      pending_d[e]    = pending_q[e] + PENDING_W'(split_hit[e]) - PENDING_W'(retire_count[e]);
      split_done_d[e] = split_done_q[e] || (split_hit[e] && split_last_i);
      error_d[e]      = error_q[e] || (split_hit[e] && split_drop_i);
      if (alloc_valid_i && alloc_onehot[e]) begin
        open_d[e]       = 1'b1;
        older_d[e]      = same_id & ~b_fired;
        pending_d[e]    = '0;
        split_done_d[e] = 1'b0;
        error_d[e]      = 1'b0;
      end
      if (b_fired[e]) split_done_d[e] = 1'b0;
      done_d[e] = split_done_d[e] && pending_d[e] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      older_q      <= '0;
      pending_q    <= '0;
      split_done_q <= '0;
      error_q      <= '0;
      done_q       <= '0;
    end else begin
      open_q       <= open_d;
      older_q      <= older_d;
      pending_q    <= pending_d;
      split_done_q <= split_done_d;
      error_q      <= error_d;
      done_q       <= done_d;
    end
  end

  // The next response is picked while the shown one waits for ready. The
  // shown entry is left out and does not count as older, so that a later
  // burst of its ID can follow it in the next cycle. B_READY only selects
  // the new pick, which keeps it off the pick itself.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      b_shown[e] = b_valid_q && b_tag_q == PTR_W'(e);
      b_fired[e] = b_shown[e] && b_ready_i;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      ready[e] = done_q[e] && !b_shown[e] && (older_q[e] & ~b_shown) == '0;
    end
  end

  assign b_load = !b_valid_q || b_ready_i;

  bhm_rr_arb #(
      .N(DEPTH)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ready),
      .advance_i(b_load),
      .gnt_o    (pick),
      .gnt_idx_o(pick_tag),
      .valid_o  (pick_valid)
  );

  always_comb begin
    pick_id    = '0;
    pick_error = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      pick_id    = pick_id | (pick[e] ? id_q[e] : '0);
      pick_error = pick_error | (pick[e] && error_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_tag_q   <= '0;
    end else if (b_load) begin
      b_valid_q <= pick_valid;
      b_tag_q   <= pick_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_id_q   <= pick_id;
      b_resp_q <= pick_error ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_id_o    = b_id_q;
  assign b_resp_o  = b_resp_q;

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    `BHM_ASSERT(NoRetireBeforeSplit, 32'(retire_count[e]) <= 32'(pending_q[e]))
    `BHM_ASSERT(PendingNoWrap, split_hit[e] |-> pending_q[e] != '1)
    `BHM_ASSERT(NoSplitAfterLast, split_hit[e] |-> !split_done_q[e])
    `BHM_ASSERT(SplitOnlyOpen, split_hit[e] |-> open_q[e])
    `BHM_ASSERT(OlderOnlyOpen, (older_q[e] & ~open_q) == '0)
    `BHM_ASSERT(NotOlderThanItself, !older_q[e][e])
  end

  `BHM_ASSERT(AllocHasRoom, alloc_valid_i |-> alloc_room_o)
  `BHM_ASSERT(SplitOpenBurst, split_valid_i |-> unsplit_count_q != '0)
  `BHM_ASSERT(UnsplitWithinOpen, 32'(unsplit_count_q) <= $countones(open_q))
  `BHM_ASSERT(BOnlyWhenRetired,
              b_valid_o |-> open_q[b_tag_q] && split_done_q[b_tag_q] && pending_q[b_tag_q] == '0)
  `BHM_ASSERT(BOldestOfItsId, b_valid_o |-> older_q[b_tag_q] == '0)
  `BHM_ASSERT(BValidHeld, b_valid_o && !b_ready_i |=> b_valid_o)
  `BHM_ASSERT(BPayloadStable, b_valid_o && !b_ready_i |=> $stable({b_id_o, b_resp_o}))
  `BHM_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `BHM_ASSERT_KNOWN(BPayloadKnown, b_valid_o ? {b_id_o, b_resp_o} : '0)
  `BHM_COVER(LinesRetireTogether, lines_together)
  `BHM_COVER(RetireBehindOlder, retire_valid_i[0] && older_q[retire_tag_i[0]] != '0)
  `BHM_COVER(FinishedBehindItsId, (done_q & ~b_shown & ~ready) != '0)

endmodule
