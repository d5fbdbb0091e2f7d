`include "bhm_assert.svh"

module bhm_rd_return
  import bhm_pkg::*;
#(
    parameter int unsigned RL_MAX = 16,
    parameter int unsigned SKIP_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // bursts in the launch stage, and leaving the alignment stage
    input logic                  tag_launch_i,
    input logic                  fwd_launch_i,
    input logic                  tag_push_i,
    input rd_tag_t               tag_i,
    input logic                  fwd_push_i,
    input logic    [BURST_W-1:0] fwd_data_i,

    // acknowledged cycles, and the drop of every unacknowledged tag at a parity clear
    input  logic              ack_read_i,
    input  logic              ack_fwd_i,
    input  logic              drop_i,
    output logic [SKIP_W-1:0] skip_o,

    // device read data
    input logic [BURST_W-1:0] phy_rdata_i,
    input logic               phy_rvalid_i,

    output logic                   rd_credit_ok_o,
    output logic                   fwd_credit_ok_o,
    output logic                   rd_done_valid_o,
    output logic      [QIDX_W-1:0] rd_done_qidx_o,
    output logic                   rob_line_valid_o,
    output rob_line_t              rob_line_o,
    output logic                   stray_o,
    output logic                   empty_o
);

  // A tag is held from the push after the alignment stage until its data
  // leaves the read data register, RL + 2 cycles. Three more entries cover the
  // bursts in the launch and alignment stages and the one being chosen.
  localparam int unsigned TAG_PIPE = 5;
  localparam int unsigned TAG_DEPTH = RL_MAX + TAG_PIPE;
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned FWD_COUNT_W = $clog2(FWD_CREDITS + 1);

  // Both fifos can give back their newest entries: the tags of reads the device
  // ignored after a parity error are dropped at the clear and pushed again on replay.
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned FWD_PTR_W = $clog2(FWD_CREDITS);

  function automatic logic [TAG_PTR_W-1:0] tag_wrap(logic [TAG_PTR_W:0] ptr);
    return (ptr >= (TAG_PTR_W + 1)'(TAG_DEPTH)) ? TAG_PTR_W'(ptr - (TAG_PTR_W + 1)'(TAG_DEPTH)) :
        TAG_PTR_W'(ptr);
  endfunction

  // tag fifo
  rd_tag_t [  TAG_DEPTH-1:0] tag_mem_q;
  logic    [  TAG_PTR_W-1:0] tag_rd_q;
  logic    [TAG_COUNT_W-1:0] tag_count_q;
  logic    [TAG_COUNT_W-1:0] tag_count_d;
  logic    [  TAG_PTR_W-1:0] tag_wr;
  rd_tag_t                   tag_head;
  logic                      tag_pop;
  logic                      tag_full;
  logic                      tag_empty;
  logic    [TAG_COUNT_W-1:0] tag_count;

  assign tag_wr    = tag_wrap((TAG_PTR_W + 1)'(tag_rd_q) + (TAG_PTR_W + 1)'(tag_count_q));
  assign tag_head  = tag_mem_q[tag_rd_q];
  assign tag_full  = tag_count_q == TAG_COUNT_W'(TAG_DEPTH);
  assign tag_empty = tag_count_q == '0;
  assign tag_count = tag_count_q;

  always_ff @(posedge clk_i) begin
    if (tag_push_i) tag_mem_q[tag_wr] <= tag_i;
  end

  // forward fifo
  logic [FWD_CREDITS-1:0][BURST_W-1:0] fwd_mem_q;
  logic [  FWD_PTR_W-1:0]              fwd_rd_q;
  logic [FWD_COUNT_W-1:0]              fwd_count_q;
  logic [FWD_COUNT_W-1:0]              fwd_count_d;
  logic [  FWD_PTR_W-1:0]              fwd_wr;
  logic [    BURST_W-1:0]              fwd_head;
  logic                                fwd_pop;
  logic                                fwd_full;
  logic                                fwd_empty;
  logic [FWD_COUNT_W-1:0]              fwd_count;

  assign fwd_wr    = fwd_rd_q + FWD_PTR_W'(fwd_count_q);
  assign fwd_head  = fwd_mem_q[fwd_rd_q];
  assign fwd_full  = fwd_count_q == FWD_COUNT_W'(FWD_CREDITS);
  assign fwd_empty = fwd_count_q == '0;
  assign fwd_count = fwd_count_q;

  always_ff @(posedge clk_i) begin
    if (fwd_push_i) fwd_mem_q[fwd_wr] <= fwd_data_i;
  end

  // tags pushed for cycles not yet acknowledged
  logic [     SKIP_W-1:0] open_tags_q;
  logic [     SKIP_W-1:0] open_fwd_q;
  logic [     SKIP_W-1:0] open_reads_q;
  logic [TAG_COUNT_W-1:0] tags_left;
  logic [FWD_COUNT_W-1:0] fwd_left;
  logic [TAG_COUNT_W-1:0] tags_dropped;
  logic [FWD_COUNT_W-1:0] fwd_dropped;

  // a forwarded burst can already have been taken, so only what is left is dropped
  always_comb begin
    tags_left    = tag_count_q - TAG_COUNT_W'(tag_pop);
    fwd_left     = fwd_count_q - FWD_COUNT_W'(fwd_pop);
    tags_dropped = (32'(open_tags_q) < 32'(tags_left)) ? TAG_COUNT_W'(open_tags_q) : tags_left;
    fwd_dropped  = (32'(open_fwd_q) < 32'(fwd_left)) ? FWD_COUNT_W'(open_fwd_q) : fwd_left;
    tag_count_d  = tags_left + TAG_COUNT_W'(tag_push_i);
    fwd_count_d  = fwd_left + FWD_COUNT_W'(fwd_push_i);
    if (drop_i) begin
      tag_count_d = tags_left - tags_dropped;
      fwd_count_d = fwd_left - fwd_dropped;
    end
  end

  assign skip_o = open_tags_q - SKIP_W'(tags_dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_rd_q     <= '0;
      tag_count_q  <= '0;
      fwd_rd_q     <= '0;
      fwd_count_q  <= '0;
      open_tags_q  <= '0;
      open_fwd_q   <= '0;
      open_reads_q <= '0;
    end else begin
      if (tag_pop) tag_rd_q <= tag_wrap((TAG_PTR_W + 1)'(tag_rd_q) + 1'b1);
      if (fwd_pop) fwd_rd_q <= fwd_rd_q + 1'b1;
      tag_count_q <= tag_count_d;
      fwd_count_q <= fwd_count_d;
      if (drop_i) begin
        open_tags_q  <= '0;
        open_fwd_q   <= '0;
        open_reads_q <= '0;
      end else begin
        open_tags_q  <= open_tags_q + SKIP_W'(tag_push_i) - SKIP_W'(ack_read_i || ack_fwd_i);
        open_fwd_q   <= open_fwd_q + SKIP_W'(fwd_push_i) - SKIP_W'(ack_fwd_i);
        open_reads_q <= open_reads_q + SKIP_W'(tag_push_i && !tag_i.fwd) - SKIP_W'(ack_read_i);
      end
    end
  end

  // credits
  logic [TAG_COUNT_W:0] tag_committed;
  logic [FWD_COUNT_W:0] fwd_committed;

  assign tag_committed = (TAG_COUNT_W + 1)'(tag_count) + (TAG_COUNT_W + 1)'(tag_push_i) +
                         (TAG_COUNT_W + 1)'(tag_launch_i);
  assign fwd_committed = (FWD_COUNT_W + 1)'(fwd_count) + (FWD_COUNT_W + 1)'(fwd_push_i) +
                         (FWD_COUNT_W + 1)'(fwd_launch_i);

  assign rd_credit_ok_o = tag_committed <= (TAG_COUNT_W + 1)'(TAG_DEPTH - 1);
  assign fwd_credit_ok_o = (fwd_committed <= (FWD_COUNT_W + 1)'(FWD_CREDITS - 2)) &&
                           (tag_committed <= (TAG_COUNT_W + 1)'(TAG_DEPTH - 2));

  // device reads still owed data
  logic                   rd_push;
  logic                   rd_accept;
  logic [TAG_COUNT_W-1:0] rd_pending_q;
  logic                   rd_issued_q;

  assign rd_push   = tag_push_i && !tag_i.fwd;
  assign rd_accept = phy_rvalid_i && (rd_pending_q != '0);
  assign stray_o   = phy_rvalid_i && (rd_pending_q == '0);

  // The PHY is not reset with the controller, so data of reads issued before
  // a reset can still arrive. It is dropped here and counted by the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= '0;
      rd_issued_q  <= 1'b0;
    end else begin
      rd_pending_q <= rd_pending_q + TAG_COUNT_W'(rd_push) - TAG_COUNT_W'(rd_accept) -
          (drop_i ? TAG_COUNT_W'(open_reads_q) : '0);
      if (rd_push) rd_issued_q <= 1'b1;
    end
  end

  // read data register
  logic               rvalid_q;
  logic [BURST_W-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
    end else begin
      rvalid_q <= rd_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_accept) rdata_q <= phy_rdata_i;
  end

  // Device data never waits, so a forwarded burst at the head is taken only in
  // a cycle without device data. In-order return at a fixed RL keeps the two
  // from ever meeting.
  logic               take_fwd;
  logic               take;
  logic [BURST_W-1:0] burst;

  assign take_fwd = !tag_empty && tag_head.fwd && !fwd_empty && !rvalid_q;
  assign take     = rvalid_q || take_fwd;
  assign burst    = take_fwd ? fwd_head : rdata_q;
  assign tag_pop  = take;
  assign fwd_pop  = take_fwd;

  // line assembly
  logic    [          1:0][BURST_W-1:0] line_q;
  logic                                 half_held_q;
  rd_tag_t                              held_tag_q;
  logic                                 done_valid_q;
  logic    [ROB_IDX_W-1:0]              done_rob_idx_q;
  logic    [   QIDX_W-1:0]              done_qidx_q;

  always_ff @(posedge clk_i) begin
    if (take) line_q[tag_head.half] <= burst;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_held_q    <= 1'b0;
      held_tag_q     <= '0;
      done_valid_q   <= 1'b0;
      done_rob_idx_q <= '0;
      done_qidx_q    <= '0;
    end else begin
      done_valid_q <= take && half_held_q;
      if (take) begin
        half_held_q <= !half_held_q;
        held_tag_q  <= tag_head;
      end
      if (take && half_held_q) begin
        done_rob_idx_q <= tag_head.rob_idx;
        done_qidx_q    <= tag_head.qidx;
      end
    end
  end

  assign rob_line_valid_o = done_valid_q;
  assign rob_line_o       = '{rob_idx: done_rob_idx_q, poison: 1'b0, data: line_q};
  assign rd_done_valid_o  = done_valid_q;
  assign rd_done_qidx_o   = done_qidx_q;
  assign empty_o          = tag_empty && !rvalid_q && !half_held_q && !done_valid_q;

  `BHM_ASSERT_INIT(FwdCreditsTwo, FWD_CREDITS >= 2)
  `BHM_ASSERT_INIT(FwdCreditsPowerOfTwo, (FWD_CREDITS & (FWD_CREDITS - 1)) == 0)

  `BHM_ASSERT(TagNoOverflow, !(tag_push_i && tag_full))
  `BHM_ASSERT(NoPushAtDrop, drop_i |-> !tag_push_i && !tag_launch_i)
  `BHM_ASSERT(DropReadsStillQueued, drop_i |-> 32'(open_reads_q) <= 32'(tags_dropped))
  `BHM_ASSERT(SkippedOnlyForwards, drop_i |-> 32'(skip_o) == 32'(open_fwd_q) - 32'(fwd_dropped))
  `BHM_ASSERT(AckWithOpenTag, (ack_read_i || ack_fwd_i) |-> open_tags_q != '0 || tag_push_i)
  `BHM_ASSERT(TagNoUnderflow, !(tag_pop && tag_empty))
  `BHM_ASSERT(FwdNoOverflow, !(fwd_push_i && fwd_full))
  `BHM_ASSERT(FwdOnlyWithTag, fwd_push_i |-> tag_push_i && tag_i.fwd)
  `BHM_ASSERT(RvalidWithTag, rvalid_q |-> !tag_empty && !tag_head.fwd)
  `BHM_ASSERT(RawRvalidWithTag, rd_accept |-> (tag_count > TAG_COUNT_W'(rvalid_q)))
  `BHM_ASSERT_KNOWN(RvalidKnown, phy_rvalid_i)
  `BHM_ASSERT(NoStrayAfterRead, phy_rvalid_i && rd_issued_q |-> rd_pending_q != '0)
  `BHM_ASSERT(PendingWithinTags, rd_pending_q <= tag_count)
  `BHM_ASSERT(FwdDataWithTag, (!tag_empty && tag_head.fwd) |-> !fwd_empty)
  `BHM_ASSERT(
      SecondHalfSameLine,
      (take && half_held_q) |-> (tag_head.rob_idx == held_tag_q.rob_idx) && (tag_head.qidx == held_tag_q.qidx) && (tag_head.half != held_tag_q.half))
  `BHM_ASSERT_KNOWN(LineValidKnown, rob_line_valid_o)

  `BHM_COVER(FwdCreditLow, !fwd_credit_ok_o)
  `BHM_COVER(RdCreditLow, !rd_credit_ok_o)
  `BHM_COVER(StrayData, stray_o)
  `BHM_COVER(MixedLine, take && half_held_q && (tag_head.fwd != held_tag_q.fwd))

endmodule
