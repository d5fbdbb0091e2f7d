`include "bhm_assert.svh"

module bhm_rd_return
  import bhm_pkg::*;
#(
    parameter int unsigned RL_MAX = 16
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
  localparam int unsigned TAG_W = $bits(rd_tag_t);

  // tag fifo
  rd_tag_t                   tag_head;
  logic                      tag_pop;
  logic                      tag_full;
  logic                      tag_empty;
  logic    [TAG_COUNT_W-1:0] tag_count;

  bhm_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (tag_push_i),
      .data_i (tag_i),
      .pop_i  (tag_pop),
      .data_o (tag_head),
      .full_o (tag_full),
      .empty_o(tag_empty),
      .count_o(tag_count)
  );

  // forward fifo
  logic [    BURST_W-1:0] fwd_head;
  logic                   fwd_pop;
  logic                   fwd_full;
  logic                   fwd_empty;
  logic [FWD_COUNT_W-1:0] fwd_count;

  bhm_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(FWD_CREDITS)
  ) u_fwd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fwd_push_i),
      .data_i (fwd_data_i),
      .pop_i  (fwd_pop),
      .data_o (fwd_head),
      .full_o (fwd_full),
      .empty_o(fwd_empty),
      .count_o(fwd_count)
  );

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
      rd_pending_q <= rd_pending_q + TAG_COUNT_W'(rd_push) - TAG_COUNT_W'(rd_accept);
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

  `BHM_ASSERT(TagNoOverflow, !(tag_push_i && tag_full))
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
