`include "bhm_assert.svh"

module bhm_wdb
  import bhm_pkg::*;
#(
    parameter int unsigned DEPTH = WDB_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // next write line waiting for data
    input  logic            line_valid_i,
    output logic            line_pop_o,
    input  line_req_t       line_req_i,
    input  logic            line_pc_i,
    input  logic            line_drop_i,
    input  logic      [8:0] line_beats_i,
    input  logic            line_last_i,

    // AXI write data
    input  logic [AXI_DATA_W-1:0] w_data_i,
    input  logic [AXI_STRB_W-1:0] w_strb_i,
    input  logic                  w_last_i,
    input  logic                  w_valid_i,
    output logic                  w_ready_o,

    // line with all its data
    input  logic      done_ready_i,
    output logic      done_valid_o,
    output line_req_t done_req_o,
    output logic      done_pc_o,
    output logic      done_drop_o,
    output logic      done_empty_o,
    output logic      done_last_o,

    // corrected old lines of read-modify-write and scrub entries, one per
    // cycle in turn, ahead of W
    input  logic       [NUM_PC-1:0] merge_valid_i,
    input  merge_req_t [NUM_PC-1:0] merge_req_i,
    output logic       [NUM_PC-1:0] merge_ready_o,

    // slot for a scrub entry
    input  logic                 scrub_alloc_req_i,
    output logic                 scrub_alloc_gnt_o,
    output logic [WDB_IDX_W-1:0] scrub_alloc_idx_o,

    // burst reads, one copy per pseudo channel
    input  logic [NUM_PC-1:0]                      rd_en_i,
    input  logic [NUM_PC-1:0][      WDB_IDX_W-1:0] rd_idx_i,
    input  logic [NUM_PC-1:0]                      rd_half_i,
    output logic [NUM_PC-1:0][        BURST_W-1:0] rd_data_o,
    output logic [NUM_PC-1:0][    BURST_BYTES-1:0] rd_ben_o,
    output logic [NUM_PC-1:0][WORDS_PER_BURST-1:0] rd_poison_o,

    // slot release, acknowledged writes and scrub entries that wrote nothing
    input logic [NUM_PC-1:0][1:0]                free_valid_i,
    input logic [NUM_PC-1:0][1:0][WDB_IDX_W-1:0] free_idx_i
);

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned ENTRY_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned FREE_PORTS = 2 * NUM_PC;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } entry_t;

  `BHM_ASSERT_INIT(EntryWidth, $bits(entry_t) == ENTRY_W)
  `BHM_ASSERT_INIT(TwoHalves, 2 * BURST_W == AXI_DATA_W)
  `BHM_ASSERT_INIT(WordsPerHalf, 2 * WORDS_PER_BURST == WORDS_PER_LINE)

  function automatic logic [AXI_DATA_W-1:0] byte_mask(logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] mask;
    for (int unsigned b = 0; b < AXI_STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic [WORDS_PER_LINE-1:0] full_words(logic [AXI_STRB_W-1:0] strb);
    logic [WORDS_PER_LINE-1:0] full;
    for (int unsigned w = 0; w < WORDS_PER_LINE; w++) full[w] = &strb[WORD_BYTES*w+:WORD_BYTES];
    return full;
  endfunction

  function automatic logic [WDB_IDX_W-1:0] lowest_free(logic [DEPTH-1:0] free);
    logic [WDB_IDX_W-1:0] idx;
    idx = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (free[i]) idx = WDB_IDX_W'(i);
    end
    return idx;
  endfunction

  // Free slot map. The lowest free slot and the any-free flag are registered
  // from the next map, to keep the 64-bit search off the scrub index and W
  // ready outputs. The search runs on the map with and without the slot
  // taken, and the W handshake and an empty line are applied after it.
  logic [DEPTH-1:0] free_q;
  logic [DEPTH-1:0] free_d;
  logic [DEPTH-1:0] free_kept;
  logic [DEPTH-1:0] free_taken;
  logic [WDB_IDX_W-1:0] low_base;
  logic [WDB_IDX_W-1:0] low_next;
  logic any_base;
  logic take_slot;
  logic [WDB_IDX_W-1:0] alloc_idx_q;
  logic slot_avail_q;
  logic [WDB_IDX_W-1:0] alloc_idx;
  logic slot_avail;
  logic alloc;
  logic scrub_alloc;

  assign alloc_idx  = alloc_idx_q;
  assign slot_avail = slot_avail_q;

  // merge arbitration
  logic [NUM_PC-1:0] merge_gnt;
  logic [$clog2(NUM_PC)-1:0] merge_pc;
  logic merge_any;
  merge_req_t merge;

  bhm_rr_arb #(
      .N(NUM_PC)
  ) u_merge_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (merge_valid_i),
      .advance_i(1'b1),
      .gnt_o    (merge_gnt),
      .gnt_idx_o(merge_pc),
      .valid_o  (merge_any)
  );

  assign merge_ready_o = merge_gnt;
  assign merge = merge_req_i[merge_pc];

  // the queue index and scrub flag are for the pseudo channel
  logic unused_merge;
  assign unused_merge = ^{merge.qidx, merge.scrub};

  // beat tracking within the current line
  logic [BEATS_W-1:0] beat_count_q;
  logic [BEATS_W-1:0] beat_count_d;
  logic [WDB_IDX_W-1:0] cur_slot_q;
  logic [WDB_IDX_W-1:0] cur_slot_d;
  logic [AXI_STRB_W-1:0] strb_acc_q;
  logic [AXI_STRB_W-1:0] strb_acc_d;
  logic first_beat;
  logic line_end;
  logic w_fire;
  logic [WDB_IDX_W-1:0] line_slot;
  logic [AXI_STRB_W-1:0] line_strb;
  logic empty_done;

  assign first_beat = (beat_count_q == '0);
  assign line_end = (beat_count_q + 1'b1 == line_beats_i);
  assign w_ready_o  = rst_ni && line_valid_i && done_ready_i && !merge_any &&
                      (!first_beat || line_drop_i || slot_avail);
  assign w_fire = w_valid_i && w_ready_o;
  assign alloc = w_fire && first_beat && !line_drop_i;
  assign line_slot = first_beat ? alloc_idx : cur_slot_q;
  assign line_strb = first_beat ? w_strb_i : (strb_acc_q | w_strb_i);
  assign line_pop_o = w_fire && line_end;

  // a line without a strobe gives its slot back at once and is never queued
  assign empty_done = w_fire && line_end && !line_drop_i && line_strb == '0;

  // a scrub slot is taken in a cycle without a W allocation
  assign scrub_alloc = scrub_alloc_req_i && slot_avail && !alloc;
  assign scrub_alloc_gnt_o = scrub_alloc;
  assign scrub_alloc_idx_o = alloc_idx;

  always_comb begin
    beat_count_d = beat_count_q;
    cur_slot_d   = cur_slot_q;
    strb_acc_d   = strb_acc_q;
    if (w_fire) begin
      beat_count_d = line_end ? '0 : beat_count_q + 1'b1;
      cur_slot_d   = line_slot;
      strb_acc_d   = line_strb;
    end
  end

  always_comb begin
    free_d = free_q;
    if (alloc || scrub_alloc) free_d[alloc_idx] = 1'b0;
    if (empty_done) free_d[line_slot] = 1'b1;
    for (int unsigned p = 0; p < NUM_PC; p++) begin
      for (int unsigned f = 0; f < 2; f++) begin
        if (free_valid_i[p][f]) free_d[free_idx_i[p][f]] = 1'b1;
      end
    end
  end

  always_comb begin
    free_kept = free_q;
    free_taken = free_q;
    free_taken[alloc_idx] = 1'b0;
    for (int unsigned p = 0; p < NUM_PC; p++) begin
      for (int unsigned f = 0; f < 2; f++) begin
        if (free_valid_i[p][f]) begin
          free_kept[free_idx_i[p][f]]  = 1'b1;
          free_taken[free_idx_i[p][f]] = 1'b1;
        end
      end
    end
  end

  assign take_slot = alloc || scrub_alloc;
  assign low_base  = take_slot ? lowest_free(free_taken) : lowest_free(free_kept);
  assign any_base  = take_slot ? |free_taken : |free_kept;

  always_comb begin
    low_next = low_base;
    if (empty_done && (!any_base || line_slot < low_base)) low_next = line_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      alloc_idx_q  <= '0;
      slot_avail_q <= 1'b1;
      beat_count_q <= '0;
      cur_slot_q   <= '0;
      strb_acc_q   <= '0;
    end else begin
      free_q       <= free_d;
      alloc_idx_q  <= low_next;
      slot_avail_q <= any_base || empty_done;
      beat_count_q <= beat_count_d;
      cur_slot_q   <= cur_slot_d;
      strb_acc_q   <= strb_acc_d;
    end
  end

  // strobes and poisoned words of every slot
  logic [     DEPTH-1:0][    AXI_STRB_W-1:0] slot_strb_q;
  logic [     DEPTH-1:0][WORDS_PER_LINE-1:0] slot_poison_q;
  logic [AXI_STRB_W-1:0]                     merge_strb;

  assign merge_strb = slot_strb_q[merge.wdb_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_strb_q   <= '0;
      slot_poison_q <= '0;
    end else begin
      if (w_fire && !line_drop_i) slot_strb_q[line_slot] <= line_strb;
      if (alloc) slot_poison_q[alloc_idx] <= '0;
      if (scrub_alloc) begin
        slot_strb_q[alloc_idx]   <= '0;
        slot_poison_q[alloc_idx] <= '0;
      end
      if (merge_any) begin
        slot_poison_q[merge.wdb_idx] <= slot_poison_q[merge.wdb_idx] |
            (merge.poison & ~full_words(merge_strb));
      end
    end
  end

  // completed line
  always_comb begin
    done_req_o         = line_req_i;
    done_req_o.write   = 1'b1;
    done_req_o.rob_idx = '0;
    done_req_o.wdb_idx = line_drop_i ? '0 : line_slot;
    for (int unsigned w = 0; w < WORDS_PER_LINE; w++) begin
      done_req_o.word_full[w] = &line_strb[WORD_BYTES*w+:WORD_BYTES];
      done_req_o.word_part[w] = |line_strb[WORD_BYTES*w+:WORD_BYTES] && !done_req_o.word_full[w];
    end
  end

  assign done_valid_o = w_fire && line_end;
  assign done_pc_o    = line_pc_i;
  assign done_drop_o  = line_drop_i;
  assign done_empty_o = empty_done;
  assign done_last_o  = line_last_i;

  // Shared write port, the merge wins and W waits. A merge fills the bytes
  // without a strobe and leaves every byte of the slot enabled.
  logic ram_wr_en;
  logic [WDB_IDX_W-1:0] ram_wr_addr;
  entry_t ram_wr_data;
  entry_t ram_wr_mask;

  always_comb begin
    ram_wr_en        = w_fire && !line_drop_i;
    ram_wr_addr      = line_slot;
    ram_wr_data.data = w_data_i;
    ram_wr_data.strb = w_strb_i;
    ram_wr_mask.data = byte_mask(w_strb_i);
    ram_wr_mask.strb = first_beat ? '1 : w_strb_i;
    if (merge_any) begin
      ram_wr_en        = 1'b1;
      ram_wr_addr      = merge.wdb_idx;
      ram_wr_data.data = merge.data;
      ram_wr_data.strb = '1;
      ram_wr_mask.data = byte_mask(~merge_strb);
      ram_wr_mask.strb = '1;
    end
  end

  // one copy per pseudo channel
  logic [NUM_PC-1:0] half_q;

  for (genvar p = 0; p < NUM_PC; p++) begin : g_copy
    entry_t rd_entry;

    bhm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(ram_wr_addr),
        .wr_data_i(ram_wr_data),
        .wr_mask_i(ram_wr_mask),
        .rd_en_i  (rd_en_i[p]),
        .rd_addr_i(rd_idx_i[p]),
        .rd_data_o(rd_entry)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_q[p]      <= 1'b0;
        rd_poison_o[p] <= '0;
      end else if (rd_en_i[p]) begin
        half_q[p] <= rd_half_i[p];
        rd_poison_o[p] <= slot_poison_q[rd_idx_i[p]][WORDS_PER_BURST*rd_half_i[p]+:WORDS_PER_BURST];
      end
    end

    assign rd_data_o[p] = half_q[p] ? rd_entry.data[BURST_W+:BURST_W] : rd_entry.data[0+:BURST_W];
    assign rd_ben_o[p]  = half_q[p] ? rd_entry.strb[BURST_BYTES+:BURST_BYTES] :
                                      rd_entry.strb[0+:BURST_BYTES];

    `BHM_ASSERT(ReadAllocatedSlot, rd_en_i[p] |-> !free_q[rd_idx_i[p]])
    `BHM_ASSERT(NoReadDuringWrite, !(rd_en_i[p] && ram_wr_en && rd_idx_i[p] == ram_wr_addr))
    `BHM_ASSERT(MergeValidHeld, merge_valid_i[p] && !merge_ready_o[p] |=> merge_valid_i[p])
    `BHM_ASSERT(MergeReqStable, merge_valid_i[p] && !merge_ready_o[p] |=> $stable(merge_req_i[p]))
  end

  // every release names an allocated slot, and no slot is released twice in a cycle
  logic [FREE_PORTS-1:0] free_valid_flat;
  logic [FREE_PORTS-1:0][WDB_IDX_W-1:0] free_idx_flat;

  assign free_valid_flat = free_valid_i;
  assign free_idx_flat   = free_idx_i;

  for (genvar f = 0; f < FREE_PORTS; f++) begin : g_free
    `BHM_ASSERT(NoDoubleFree, free_valid_flat[f] |-> !free_q[free_idx_flat[f]])
    for (genvar g = f + 1; g < FREE_PORTS; g++) begin : g_pair
      `BHM_ASSERT(FreesDistinct,
                  free_valid_flat[f] && free_valid_flat[g] |-> free_idx_flat[f] != free_idx_flat[g])
    end
  end

  // W channel
  `BHM_ASSERT(WValidHeld, w_valid_i && !w_ready_o |=> w_valid_i)
  `BHM_ASSERT(WPayloadStable, w_valid_i && !w_ready_o |=> $stable({w_data_i, w_strb_i, w_last_i}))
  `BHM_ASSERT(WLastMatchesBurst, w_fire |-> w_last_i == (line_end && line_last_i))
  `BHM_ASSERT_KNOWN(WReadyKnown, w_ready_o)

  // merges and scrub slots
  `BHM_ASSERT(MergeToAllocatedSlot, merge_any |-> !free_q[merge.wdb_idx])
  `BHM_ASSERT(MergeNotIntoOpenLine, merge_any && !first_beat |-> merge.wdb_idx != cur_slot_q)
  `BHM_ASSERT(NoWriteWithMerge, merge_any |-> !w_fire)
  `BHM_ASSERT(OneAllocPerCycle, !(alloc && scrub_alloc))
  `BHM_ASSERT(EmptyLineOwnsSlot, empty_done && !first_beat |-> !free_q[line_slot])

  // slot map invariants
  `BHM_ASSERT(LowestFreeFollowsMap, alloc_idx_q == lowest_free(free_q))
  `BHM_ASSERT(AnyFreeFollowsMap, slot_avail_q == (|free_q))
  `BHM_ASSERT(AllocFromFree, (alloc || scrub_alloc) |-> free_q[alloc_idx])
  `BHM_ASSERT(BeatsInLine, line_valid_i |-> beat_count_q < line_beats_i)
  `BHM_ASSERT(DoneHasRoom, done_valid_o |-> done_ready_i)
  `BHM_COVER(BufferFull, free_q == '0)
  `BHM_COVER(MergesBothChannels, &merge_valid_i)
  `BHM_COVER(ScrubWaitsForW, scrub_alloc_req_i && alloc)
  `BHM_COVER(EmptySingleBeat, empty_done && first_beat)
  `BHM_COVER(EmptyManyBeats, empty_done && !first_beat)

endmodule
