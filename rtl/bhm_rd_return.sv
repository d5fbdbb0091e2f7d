`include "bhm_assert.svh"

module bhm_rd_return
  import bhm_pkg::*;
  import bhm_ecc_pkg::*;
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

    // check-burst cache: fills, check bytes of data bursts, and the line's end
    output logic                                    fill_valid_o,
    output logic [      CBC_IDX_W-1:0]              fill_idx_o,
    output logic [        BURST_W-1:0]              fill_data_o,
    output logic [      CBC_IDX_W-1:0]              look_idx_o,
    output logic [                4:0]              look_pos_o,
    input  logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] look_check_i,
    output logic                                    unpin_valid_o,
    output logic [      CBC_IDX_W-1:0]              unpin_idx_o,
    output logic                                    inval_valid_o,
    output logic [      CBC_IDX_W-1:0]              inval_idx_o,
    output logic [                4:0]              inval_pos_o,

    output logic                    rd_credit_ok_o,
    output logic                    fwd_credit_ok_o,
    output logic                    rd_done_valid_o,
    output logic       [QIDX_W-1:0] rd_done_qidx_o,
    output rd_result_e              rd_done_result_o,
    output logic                    rob_line_valid_o,
    output rob_line_t               rob_line_o,

    // corrected old line to merge, scrub slot to free, decode events
    output logic                       merge_valid_o,
    output merge_req_t                 merge_req_o,
    output logic                       scrub_free_valid_o,
    output logic       [WDB_IDX_W-1:0] scrub_free_idx_o,
    output logic                       ecc_event_valid_o,
    output ecc_event_t                 ecc_event_o,

    output logic stray_o,
    output logic empty_o
);

  // A tag is held from the push after the alignment stage until its data
  // arrives, RL + 1 cycles. Three more entries cover the bursts in the launch
  // and alignment stages and the one being chosen.
  localparam int unsigned TAG_PIPE = 4;
  localparam int unsigned TAG_DEPTH = RL_MAX + TAG_PIPE;
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned FWD_COUNT_W = $clog2(FWD_CREDITS + 1);

  // Both fifos can give back their newest entries: the tags of reads the device
  // ignored after a parity error are dropped at the clear and pushed again on replay.
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned FWD_PTR_W = $clog2(FWD_CREDITS);

  // the head is read through a copy padded with zeros to the pointer's range, so that no read
  // passes the last entry and every simulator and the netlist give the same value
  localparam int unsigned TAG_SPAN = 1 << TAG_PTR_W;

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
  rd_tag_t [   TAG_SPAN-1:0] tag_span;

  assign tag_wr    = tag_wrap((TAG_PTR_W + 1)'(tag_rd_q) + (TAG_PTR_W + 1)'(tag_count_q));
  assign tag_span  = $bits(tag_span)'(tag_mem_q);
  assign tag_head  = tag_span[tag_rd_q];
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

  // A forwarded burst can already have been taken, so only what is left is
  // dropped. Device data never takes an unacknowledged tag, because the device
  // ignored every read from the failing cycle on, so the drop looks at the
  // forwarded pops alone and the data valid stays off this arithmetic.
  logic                   dev_pop;

  always_comb begin
    tags_left    = tag_count_q - TAG_COUNT_W'(fwd_pop);
    fwd_left     = fwd_count_q - FWD_COUNT_W'(fwd_pop);
    tags_dropped = (32'(open_tags_q) < 32'(tags_left)) ? TAG_COUNT_W'(open_tags_q) : tags_left;
    fwd_dropped  = (32'(open_fwd_q) < 32'(fwd_left)) ? FWD_COUNT_W'(open_fwd_q) : fwd_left;
    tag_count_d  = tags_left - TAG_COUNT_W'(dev_pop) + TAG_COUNT_W'(tag_push_i);
    fwd_count_d  = fwd_left + FWD_COUNT_W'(fwd_push_i);
    if (drop_i) begin
      tag_count_d = tags_left - TAG_COUNT_W'(dev_pop) - tags_dropped;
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

  assign rd_push   = tag_push_i && !tag_i.fwd;
  assign rd_accept = phy_rvalid_i && (rd_pending_q != '0);
  assign stray_o   = phy_rvalid_i && (rd_pending_q == '0);

  // Data with no read owed, such as that of reads issued before a reset, is
  // dropped here and counted by the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= '0;
    end else begin
      rd_pending_q <= rd_pending_q + TAG_COUNT_W'(rd_push) - TAG_COUNT_W'(rd_accept) -
          (drop_i ? TAG_COUNT_W'(open_reads_q) : '0);
    end
  end

  // Data arrival. The head tag is popped with its data, a check burst fills
  // the cache and a data burst fetches its four check bytes. A forwarded burst
  // at the head is taken at once, because in-order return at a fixed RL never
  // brings device data while a forwarded tag is at the head.
  logic take_fwd;
  logic take;

  assign take_fwd     = !tag_empty && tag_head.fwd && !fwd_empty;
  assign take         = rd_accept || take_fwd;
  assign tag_pop      = take;
  assign fwd_pop      = take_fwd;
  assign dev_pop      = rd_accept;

  assign fill_valid_o = rd_accept && tag_head.check;
  assign fill_idx_o   = tag_head.cidx;
  assign fill_data_o  = phy_rdata_i;
  assign look_idx_o   = tag_head.cidx;
  assign look_pos_o   = {tag_head.slot[1:0], tag_head.half, 2'b00};

  // a line's data bursts are consecutive tags, so no check burst comes between them
  logic line_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) line_open_q <= 1'b0;
    else if (take && !tag_head.check) line_open_q <= !line_open_q;
  end

  // read data register
  logic                                       rd_valid_q;
  rd_tag_t                                    rd_tag_q;
  logic    [        BURST_W-1:0]              rd_data_q;
  logic    [WORDS_PER_BURST-1:0][CHECK_W-1:0] rd_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_tag_q   <= '0;
    end else begin
      rd_valid_q <= take && !tag_head.check;
      if (take) rd_tag_q <= tag_head;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      rd_data_q  <= take_fwd ? fwd_head : phy_rdata_i;
      rd_check_q <= look_check_i;
    end
  end

  // decode, forwarded bursts pass clean
  ecc_word_t [WORDS_PER_BURST-1:0] dec;

  always_comb begin
    for (int unsigned w = 0; w < WORDS_PER_BURST; w++) begin
      dec[w] = ecc_decode(rd_data_q[WORD_W*w+:WORD_W], rd_check_q[w]);
      if (rd_tag_q.fwd) begin
        dec[w].ce   = 1'b0;
        dec[w].ue   = 1'b0;
        dec[w].synd = '0;
        dec[w].data = rd_data_q[WORD_W*w+:WORD_W];
      end
    end
  end

  // decode register
  logic                                       dec_valid_q;
  rd_tag_t                                    dec_tag_q;
  logic    [        BURST_W-1:0]              dec_data_q;
  logic    [WORDS_PER_BURST-1:0]              dec_ce_q;
  logic    [WORDS_PER_BURST-1:0]              dec_ue_q;
  logic    [WORDS_PER_BURST-1:0][CHECK_W-1:0] dec_synd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_tag_q   <= '0;
      dec_ce_q    <= '0;
      dec_ue_q    <= '0;
    end else begin
      dec_valid_q <= rd_valid_q;
      if (rd_valid_q) begin
        dec_tag_q <= rd_tag_q;
        for (int unsigned w = 0; w < WORDS_PER_BURST; w++) begin
          dec_ce_q[w] <= dec[w].ce;
          dec_ue_q[w] <= dec[w].ue;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      for (int unsigned w = 0; w < WORDS_PER_BURST; w++) begin
        dec_data_q[WORD_W*w+:WORD_W] <= dec[w].data;
        dec_synd_q[w]                <= dec[w].synd;
      end
    end
  end

  // line assembly, the first half waits for the second
  logic    [                1:0][BURST_W-1:0] line_q;
  logic                                       half_held_q;
  rd_tag_t                                    held_tag_q;
  logic    [WORDS_PER_BURST-1:0]              held_ce_q;
  logic    [WORDS_PER_BURST-1:0]              held_ue_q;
  logic    [WORDS_PER_BURST-1:0][CHECK_W-1:0] held_synd_q;
  logic                                       line_end;

  assign line_end = dec_valid_q && half_held_q;

  always_ff @(posedge clk_i) begin
    if (dec_valid_q) line_q[dec_tag_q.half] <= dec_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_held_q <= 1'b0;
      held_tag_q  <= '0;
      held_ce_q   <= '0;
      held_ue_q   <= '0;
      held_synd_q <= '0;
    end else if (dec_valid_q) begin
      half_held_q <= !half_held_q;
      held_tag_q  <= dec_tag_q;
      held_ce_q   <= dec_ce_q;
      held_ue_q   <= dec_ue_q;
      held_synd_q <= dec_synd_q;
    end
  end

  // words of the whole line in line order
  logic [WORDS_PER_LINE-1:0]              line_ce;
  logic [WORDS_PER_LINE-1:0]              line_ue;
  logic [WORDS_PER_LINE-1:0][CHECK_W-1:0] line_synd;
  logic [               2:0]              ce_word;
  logic [               2:0]              ue_word;

  always_comb begin
    if (dec_tag_q.half) begin
      line_ce   = {dec_ce_q, held_ce_q};
      line_ue   = {dec_ue_q, held_ue_q};
      line_synd = {dec_synd_q, held_synd_q};
    end else begin
      line_ce   = {held_ce_q, dec_ce_q};
      line_ue   = {held_ue_q, dec_ue_q};
      line_synd = {held_synd_q, dec_synd_q};
    end
  end

  always_comb begin
    ce_word = '0;
    ue_word = '0;
    for (int i = WORDS_PER_LINE - 1; i >= 0; i--) begin
      if (line_ce[i]) ce_word = 3'(i);
      if (line_ue[i]) ue_word = 3'(i);
    end
  end

  // result of the line
  logic       device_line;
  logic       any_ce;
  logic       any_ue;
  logic       retry;
  logic       to_rob;
  logic       to_merge;
  logic       scrub_clean;
  rd_result_e result;

  assign device_line = !dec_tag_q.fwd;
  assign any_ce      = |line_ce;
  assign any_ue      = |line_ue;
  assign retry       = device_line && any_ue && !dec_tag_q.retry;

  always_comb begin
    to_rob      = 1'b0;
    to_merge    = 1'b0;
    scrub_clean = 1'b0;
    result      = RD_FINAL;
    if (retry) begin
      result = RD_RETRY;
    end else if (device_line && dec_tag_q.etype == ENTRY_RMW) begin
      to_merge = 1'b1;
      result   = RD_MERGE;
    end else if (device_line && dec_tag_q.etype == ENTRY_SCRUB) begin
      to_merge    = any_ce;
      scrub_clean = !any_ce;
      result      = any_ce ? RD_MERGE : RD_FINAL;
    end else begin
      to_rob = 1'b1;
    end
  end

  // line outputs, level with the line register
  logic                            done_valid_q;
  rd_result_e                      done_result_q;
  logic       [        QIDX_W-1:0] done_qidx_q;
  logic       [     ROB_IDX_W-1:0] done_rob_idx_q;
  logic       [     WDB_IDX_W-1:0] done_wdb_idx_q;
  logic       [     CBC_IDX_W-1:0] done_cidx_q;
  logic       [               1:0] done_group_slot_q;
  logic                            done_scrub_q;
  logic                            rob_valid_q;
  logic                            poison_q;
  logic                            merge_valid_q;
  logic       [WORDS_PER_LINE-1:0] merge_poison_q;
  logic                            scrub_free_q;
  logic                            unpin_q;
  logic                            inval_q;
  logic                            event_valid_q;
  ecc_event_t                      event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q      <= 1'b0;
      done_result_q     <= RD_FINAL;
      done_qidx_q       <= '0;
      done_rob_idx_q    <= '0;
      done_wdb_idx_q    <= '0;
      done_cidx_q       <= '0;
      done_group_slot_q <= '0;
      done_scrub_q      <= 1'b0;
      rob_valid_q       <= 1'b0;
      poison_q          <= 1'b0;
      merge_valid_q     <= 1'b0;
      merge_poison_q    <= '0;
      scrub_free_q      <= 1'b0;
      unpin_q           <= 1'b0;
      inval_q           <= 1'b0;
      event_valid_q     <= 1'b0;
      event_q           <= '0;
    end else begin
      done_valid_q  <= line_end;
      rob_valid_q   <= line_end && to_rob;
      merge_valid_q <= line_end && to_merge;
      scrub_free_q  <= line_end && scrub_clean;
      unpin_q       <= line_end && device_line;
      inval_q       <= line_end && retry;
      event_valid_q <= line_end && device_line && !retry && (any_ce || any_ue);
      if (line_end) begin
        done_result_q <= result;
        done_qidx_q <= dec_tag_q.qidx;
        done_rob_idx_q <= dec_tag_q.rob_idx;
        done_wdb_idx_q <= dec_tag_q.wdb_idx;
        done_cidx_q <= dec_tag_q.cidx;
        done_group_slot_q <= dec_tag_q.slot[1:0];
        done_scrub_q <= dec_tag_q.etype == ENTRY_SCRUB;
        poison_q <= device_line && any_ue;
        merge_poison_q <= line_ue;
        event_q <= '{
            ce: any_ce,
            ue: any_ue,
            ce_word: ce_word,
            ce_synd: any_ce ? line_synd[ce_word] : '0,
            ue_word: ue_word,
            ue_synd: any_ue ? line_synd[ue_word] : '0,
            bank: dec_tag_q.bank,
            row: dec_tag_q.row,
            slot: dec_tag_q.slot
        };
      end
    end
  end

  assign rd_done_valid_o = done_valid_q;
  assign rd_done_qidx_o = done_qidx_q;
  assign rd_done_result_o = done_result_q;
  assign rob_line_valid_o = rob_valid_q;
  assign rob_line_o = '{rob_idx: done_rob_idx_q, poison: poison_q, data: line_q};
  assign merge_valid_o = merge_valid_q;
  assign merge_req_o = '{
          qidx: done_qidx_q,
          scrub: done_scrub_q,
          wdb_idx: done_wdb_idx_q,
          poison: merge_poison_q,
          data: line_q
      };
  assign scrub_free_valid_o = scrub_free_q;
  assign scrub_free_idx_o = done_wdb_idx_q;
  assign unpin_valid_o = unpin_q;
  assign unpin_idx_o = done_cidx_q;
  assign inval_valid_o = inval_q;
  assign inval_idx_o = done_cidx_q;
  assign inval_pos_o = {done_group_slot_q, 3'b000};
  assign ecc_event_valid_o = event_valid_q;
  assign ecc_event_o = event_q;
  assign empty_o = tag_empty && !rd_valid_q && !dec_valid_q && !half_held_q && !done_valid_q;

  `BHM_ASSERT_INIT(FwdCreditsTwo, FWD_CREDITS >= 2)
  `BHM_ASSERT_INIT(FwdCreditsPowerOfTwo, (FWD_CREDITS & (FWD_CREDITS - 1)) == 0)

  `BHM_ASSERT(TagNoOverflow, !(tag_push_i && tag_full))
  `BHM_ASSERT(NoPushAtDrop, drop_i |-> !tag_push_i && !tag_launch_i)
  `BHM_ASSERT(DropReadsStillQueued, drop_i |-> 32'(open_reads_q) <= 32'(tags_dropped))
  `BHM_ASSERT(SkippedOnlyForwards, drop_i |-> 32'(skip_o) == 32'(open_fwd_q) - 32'(fwd_dropped))
  `BHM_ASSERT(AckWithOpenTag, (ack_read_i || ack_fwd_i) |-> open_tags_q != '0 || tag_push_i)
  `BHM_ASSERT(TagNoUnderflow, !(tag_pop && tag_empty))
  `BHM_ASSERT(TagReadInRange, 32'(tag_rd_q) < TAG_DEPTH)
  `BHM_ASSERT(FwdNoOverflow, !(fwd_push_i && fwd_full))
  `BHM_ASSERT(FwdOnlyWithTag, fwd_push_i |-> tag_push_i && tag_i.fwd)
  `BHM_ASSERT(CheckNeverForwarded, tag_push_i |-> !(tag_i.fwd && tag_i.check))
  `BHM_ASSERT(DataWithDeviceTag, rd_accept |-> !tag_empty && !tag_head.fwd)
  `BHM_ASSERT(DropSparesDeviceTag, drop_i && dev_pop |-> 32'(open_tags_q) < 32'(tag_count_q))
  `BHM_ASSERT_KNOWN(RvalidKnown, phy_rvalid_i)
  `BHM_ASSERT(PendingWithinTags, rd_pending_q <= tag_count)
  `BHM_ASSERT(FwdDataWithTag, (!tag_empty && tag_head.fwd) |-> !fwd_empty)
  `BHM_ASSERT(NoCheckInsideLine, take && tag_head.check |-> !line_open_q)
  // the two halves of a line carry the same tag but for the half
  `BHM_ASSERT(SecondHalfSameLine, line_end |-> (dec_tag_q ^ held_tag_q) == rd_tag_t'(1))
  `BHM_ASSERT(
      ReadEntryType,
      line_end && device_line |-> dec_tag_q.etype inside {ENTRY_READ, ENTRY_RMW, ENTRY_SCRUB})
  `BHM_ASSERT_KNOWN(LineValidKnown, rob_line_valid_o)
  `BHM_ASSERT_KNOWN(DoneValidKnown, rd_done_valid_o)
  `BHM_ASSERT(
      LineOnlyWithDone,
      (rob_line_valid_o || merge_valid_o || scrub_free_valid_o || unpin_valid_o || ecc_event_valid_o) |-> rd_done_valid_o)
  `BHM_ASSERT(
      RetryAlone,
      rd_done_valid_o && rd_done_result_o == RD_RETRY |-> !rob_line_valid_o && !merge_valid_o && !ecc_event_valid_o && !scrub_free_valid_o && unpin_valid_o && inval_valid_o)

  `BHM_COVER(FwdCreditLow, !fwd_credit_ok_o)
  `BHM_COVER(RdCreditLow, !rd_credit_ok_o)
  `BHM_COVER(StrayData, stray_o)
  `BHM_COVER(FillThenData, $past(fill_valid_o) && rd_accept)
  `BHM_COVER(CorrectedLine, ecc_event_valid_o && ecc_event_o.ce && !ecc_event_o.ue)
  `BHM_COVER(RetriedLine, inval_valid_o)

endmodule
