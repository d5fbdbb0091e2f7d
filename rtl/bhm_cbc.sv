`include "bhm_assert.svh"

module bhm_cbc
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS = 14,
    parameter int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES,
    localparam int unsigned NUM_INSERTS = 2,
    localparam int unsigned POS_W = $clog2(BURST_BYTES)
) (
    input logic clk_i,
    input logic rst_ni,

    // queue state, as registered in the queue
    input logic       [NUM_ENTRIES-1:0] valid_i,
    input txq_entry_t [NUM_ENTRIES-1:0] entries_i,

    // inserts into the queue, a cycle ahead of valid_i (host line, internal entry)
    input logic [NUM_INSERTS-1:0]                 ins_valid_i,
    input logic [NUM_INSERTS-1:0][    QIDX_W-1:0] ins_idx_i,
    input logic [NUM_INSERTS-1:0][MAX_BANK_W-1:0] ins_bank_i,
    input logic [NUM_INSERTS-1:0][ MAX_ROW_W-1:0] ins_row_i,
    input logic [NUM_INSERTS-1:0][    SLOT_W-1:0] ins_slot_i,

    // lookup, one cycle behind the queue
    output logic [NUM_ENTRIES-1:0]                hit_o,
    output logic [NUM_ENTRIES-1:0]                fill_o,
    output logic [NUM_ENTRIES-1:0]                block_o,
    output logic [NUM_ENTRIES-1:0][CBC_IDX_W-1:0] idx_o,
    output logic                                  stall_o,

    // scheduler choice
    input col_issue_t pick_i,

    // write-back requests
    output logic     wb_valid_o,
    output int_req_t wb_req_o,
    input  logic     wb_ready_i,

    // write-back data
    input  logic                   wb_rd_en_i,
    input  logic [  CBC_IDX_W-1:0] wb_rd_idx_i,
    output logic [    BURST_W-1:0] wb_rd_data_o,
    output logic [BURST_BYTES-1:0] wb_rd_ben_o,

    input logic                 wb_ack_valid_i,
    input logic [CBC_IDX_W-1:0] wb_ack_idx_i,

    // check bytes of written words
    input logic                                    dep_valid_i,
    input logic [      CBC_IDX_W-1:0]              dep_idx_i,
    input logic [          POS_W-1:0]              dep_pos_i,
    input logic [WORDS_PER_BURST-1:0]              dep_word_i,
    input logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] dep_check_i,
    input logic                                    dep_unpin_i,

    // returned check bursts
    input logic                 fill_valid_i,
    input logic [CBC_IDX_W-1:0] fill_idx_i,
    input logic [  BURST_W-1:0] fill_data_i,

    // check bytes of a returned data burst
    input  logic [      CBC_IDX_W-1:0]              look_idx_i,
    input  logic [          POS_W-1:0]              look_pos_i,
    output logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] look_check_o,

    // line ends
    input logic                 unpin_valid_i,
    input logic [CBC_IDX_W-1:0] unpin_idx_i,
    input logic                 inval_valid_i,
    input logic [CBC_IDX_W-1:0] inval_idx_i,
    input logic [    POS_W-1:0] inval_pos_i,

    // flush and counters
    input  logic       flush_i,
    output logic       flush_busy_o,
    input  logic       stats_clear_i,
    output cbc_stats_t stats_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  // A write's queue entry retires at its last burst but holds its pin until
  // the deposit, so the pins of one entry can briefly exceed the queue depth.
  localparam int unsigned PIN_W = $clog2(NUM_ENTRIES + 1) + 1;
  localparam int unsigned PEND_W = 3;
  localparam logic [PEND_W-1:0] PEND_MAX = '1;
  localparam int unsigned STATS_W = 32;
  localparam int unsigned GROUP_LSB = 2;
  localparam int unsigned WORD_POS_W = $clog2(WORDS_PER_BURST);
  localparam int unsigned LINE_POS_W = $clog2(WORDS_PER_LINE);
  localparam int unsigned LINES_PER_GROUP = BURST_BYTES / WORDS_PER_LINE;

  `BHM_ASSERT_INIT(CbcBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)
  `BHM_ASSERT_INIT(CbcRowBitsLegal, ROW_BITS >= 13 && ROW_BITS <= MAX_ROW_W)
  `BHM_ASSERT_INIT(CbcIndexFits, CBC_ENTRIES == (1 << CBC_IDX_W))
  `BHM_ASSERT_INIT(CbcGroupBytes, BURST_BYTES == LINES_PER_GROUP * WORDS_PER_LINE)

  typedef logic [BURST_BYTES-1:0] byte_mask_t;
  typedef logic [BURST_BYTES-1:0][CHECK_W-1:0] check_burst_t;

  // an index that is unknown while its valid is low selects nothing
  function automatic logic [CBC_ENTRIES-1:0] entry_select(input logic valid,
                                                          input logic [CBC_IDX_W-1:0] idx);
    logic [CBC_ENTRIES-1:0] select;
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      select[c] = valid && idx == CBC_IDX_W'(c);
    end
    return select;
  endfunction

  function automatic logic [CBC_IDX_W-1:0] lowest(input logic [CBC_ENTRIES-1:0] mask);
    logic [CBC_IDX_W-1:0] idx;
    idx = '0;
    for (int c = CBC_ENTRIES - 1; c >= 0; c--) begin
      if (mask[c]) idx = CBC_IDX_W'(c);
    end
    return idx;
  endfunction

  function automatic logic [CBC_IDX_W-1:0] encode(input logic [CBC_ENTRIES-1:0] onehot);
    logic [CBC_IDX_W-1:0] idx;
    idx = '0;
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      if (onehot[c]) idx = idx | CBC_IDX_W'(c);
    end
    return idx;
  endfunction

  // entry state
  logic         [CBC_ENTRIES-1:0]                              tag_valid_q;
  logic         [CBC_ENTRIES-1:0]                              tag_valid_d;
  logic         [CBC_ENTRIES-1:0][     BANK_W-1:0]             tag_bank_q;
  logic         [CBC_ENTRIES-1:0][     BANK_W-1:0]             tag_bank_d;
  logic         [CBC_ENTRIES-1:0][   ROW_BITS-1:0]             tag_row_q;
  logic         [CBC_ENTRIES-1:0][   ROW_BITS-1:0]             tag_row_d;
  logic         [CBC_ENTRIES-1:0][    GROUP_W-1:0]             tag_group_q;
  logic         [CBC_ENTRIES-1:0][    GROUP_W-1:0]             tag_group_d;
  byte_mask_t   [CBC_ENTRIES-1:0]                              byte_valid_q;
  byte_mask_t   [CBC_ENTRIES-1:0]                              byte_valid_d;
  byte_mask_t   [CBC_ENTRIES-1:0]                              dirty_q;
  byte_mask_t   [CBC_ENTRIES-1:0]                              dirty_d;
  byte_mask_t   [CBC_ENTRIES-1:0]                              wb_mask_q;
  byte_mask_t   [CBC_ENTRIES-1:0]                              wb_mask_d;
  logic         [CBC_ENTRIES-1:0][BURST_BYTES-1:0][PEND_W-1:0] skip_q;
  logic         [CBC_ENTRIES-1:0][BURST_BYTES-1:0][PEND_W-1:0] skip_d;
  logic         [CBC_ENTRIES-1:0][      PIN_W-1:0]             pin_q;
  logic         [CBC_ENTRIES-1:0][      PIN_W-1:0]             pin_d;
  logic         [CBC_ENTRIES-1:0][     PEND_W-1:0]             fill_pend_q;
  logic         [CBC_ENTRIES-1:0][     PEND_W-1:0]             fill_pend_d;
  logic         [CBC_ENTRIES-1:0]                              queued_q;
  logic         [CBC_ENTRIES-1:0]                              queued_d;
  logic         [CBC_ENTRIES-1:0]                              in_flight_q;
  logic         [CBC_ENTRIES-1:0]                              in_flight_d;
  logic         [  CBC_IDX_W-1:0]                              last_alloc_q;
  logic         [  CBC_IDX_W-1:0]                              last_alloc_d;
  check_burst_t [CBC_ENTRIES-1:0]                              data_q;

  // The pick comes from the scheduler's register, a cycle after its choice, and carries the
  // entry index and the alloc bit from the registered lookup.
  logic                                                        pick_first;
  logic                                                        pick_read;
  logic                                                        pick_write;
  logic                                                        pick_use;
  logic                                                        pick_fill;
  logic                                                        pick_wb;
  logic                                                        pick_alloc;
  logic         [    GROUP_W-1:0]                              pick_group;

  assign pick_first = pick_i.first && pick_i.op != COL_NOP;
  assign pick_read  = pick_first && (pick_i.op == COL_RD || pick_i.op == COL_RDA);
  assign pick_write = pick_first && (pick_i.op == COL_WR || pick_i.op == COL_WRA);
  assign pick_use   = pick_read || (pick_write && !pick_i.check);
  assign pick_fill  = pick_read && pick_i.check;
  assign pick_wb    = pick_write && pick_i.check;
  assign pick_alloc = pick_use && pick_i.alloc;
  assign pick_group = pick_i.check ? pick_i.col[GROUP_W-1:0] : pick_i.col[COL_W-1-:GROUP_W];

  // events by entry
  logic [CBC_ENTRIES-1:0] alloc_sel;
  logic [CBC_ENTRIES-1:0] use_sel;
  logic [CBC_ENTRIES-1:0] fill_pick_sel;
  logic [CBC_ENTRIES-1:0] wb_pick_sel;
  logic [CBC_ENTRIES-1:0] wb_take_sel;
  logic [CBC_ENTRIES-1:0] ack_sel;
  logic [CBC_ENTRIES-1:0] dep_sel;
  logic [CBC_ENTRIES-1:0] dep_unpin_sel;
  logic [CBC_ENTRIES-1:0] fill_sel;
  logic [CBC_ENTRIES-1:0] unpin_sel;
  logic [CBC_ENTRIES-1:0] inval_sel;
  logic                   wb_valid_q;
  logic [  CBC_IDX_W-1:0] wb_idx_q;

  assign alloc_sel     = entry_select(pick_alloc, pick_i.cidx);
  assign use_sel       = entry_select(pick_use, pick_i.cidx);
  assign fill_pick_sel = entry_select(pick_fill, pick_i.cidx);
  assign wb_pick_sel   = entry_select(pick_wb, pick_i.cidx);
  assign wb_take_sel   = entry_select(wb_valid_q && wb_ready_i, wb_idx_q);
  assign ack_sel       = entry_select(wb_ack_valid_i, wb_ack_idx_i);
  assign dep_sel       = entry_select(dep_valid_i, dep_idx_i);
  assign dep_unpin_sel = entry_select(dep_valid_i && dep_unpin_i, dep_idx_i);
  assign fill_sel      = entry_select(fill_valid_i, fill_idx_i);
  assign unpin_sel     = entry_select(unpin_valid_i, unpin_idx_i);
  assign inval_sel     = entry_select(inval_valid_i, inval_idx_i);

  // byte masks of the deposit and the invalidation
  byte_mask_t   dep_mask;
  byte_mask_t   inval_mask;
  check_burst_t dep_bytes;

  always_comb begin
    for (int unsigned b = 0; b < BURST_BYTES; b++) begin
      dep_mask[b] = dep_pos_i[POS_W-1:WORD_POS_W] == b[POS_W-1:WORD_POS_W] &&
          dep_word_i[b[WORD_POS_W-1:0]];
      dep_bytes[b] = dep_check_i[b[WORD_POS_W-1:0]];
      inval_mask[b] = inval_pos_i[POS_W-1:LINE_POS_W] == b[POS_W-1:LINE_POS_W];
    end
  end

  // A fill skips every byte that was dirty at any time since it was chosen,
  // not only the bytes valid when it returns. An invalidation can clear a byte
  // that a write-back made clean after the fill read the device, and the fill
  // must not bring the old value back. A byte dirty now is skipped by every
  // pending fill of its entry, so the fills that skip a byte are always the
  // oldest ones, and a count per byte (skip_q) says how many they are. Fills
  // return in the order they were chosen.
  byte_mask_t [CBC_ENTRIES-1:0] fill_write;

  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      for (int unsigned b = 0; b < BURST_BYTES; b++) begin
        fill_write[c][b] = fill_sel[c] && !byte_valid_q[c][b] && skip_q[c][b] == '0;
      end
      if (dep_sel[c]) fill_write[c] = fill_write[c] & ~dep_mask;
    end
  end

  byte_mask_t [CBC_ENTRIES-1:0]             valid_next;
  byte_mask_t [CBC_ENTRIES-1:0]             dep_entry_mask;
  logic       [CBC_ENTRIES-1:0][ PIN_W-1:0] pin_hold;
  logic       [CBC_ENTRIES-1:0][PEND_W-1:0] fill_pend_hold;

  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      dep_entry_mask[c] = dep_sel[c] ? dep_mask : '0;

      // an invalidation that meets a fill in the same cycle is applied after it
      valid_next[c] = byte_valid_q[c] | fill_write[c];
      if (inval_sel[c]) valid_next[c] = valid_next[c] & (~inval_mask | dirty_q[c]);
      valid_next[c] = valid_next[c] | dep_entry_mask[c];

      pin_hold[c] = pin_q[c] - PIN_W'(unpin_sel[c]) - PIN_W'(dep_unpin_sel[c]);
      fill_pend_hold[c] = fill_pend_q[c] - PEND_W'(fill_sel[c]);
    end
  end

  // an allocated entry is idle, so it is already clean and has no pending fill
  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      tag_valid_d[c] = tag_valid_q[c] || alloc_sel[c];
      tag_bank_d[c] = alloc_sel[c] ? pick_i.bank[BANK_W-1:0] : tag_bank_q[c];
      tag_row_d[c] = alloc_sel[c] ? pick_i.row[ROW_BITS-1:0] : tag_row_q[c];
      tag_group_d[c] = alloc_sel[c] ? pick_group : tag_group_q[c];
      byte_valid_d[c] = alloc_sel[c] ? '0 : valid_next[c];

      dirty_d[c] = (wb_pick_sel[c] ? '0 : dirty_q[c]) | dep_entry_mask[c];
      wb_mask_d[c] = wb_pick_sel[c] ? dirty_q[c] : wb_mask_q[c];

      pin_d[c] = use_sel[c] ? pin_hold[c] + 1'b1 : pin_hold[c];
      fill_pend_d[c] = fill_pick_sel[c] ? fill_pend_hold[c] + 1'b1 : fill_pend_hold[c];
      for (int unsigned b = 0; b < BURST_BYTES; b++) begin
        if (dirty_q[c][b] || dep_entry_mask[c][b]) skip_d[c][b] = fill_pend_d[c];
        else if (fill_sel[c] && skip_q[c][b] != '0) skip_d[c][b] = skip_q[c][b] - 1'b1;
        else skip_d[c][b] = skip_q[c][b];
      end

      queued_d[c] = (queued_q[c] || wb_take_sel[c]) && !wb_pick_sel[c];
      in_flight_d[c] = wb_pick_sel[c] || (in_flight_q[c] && !ack_sel[c]);
    end
  end

  assign last_alloc_d = pick_alloc ? pick_i.cidx : last_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q  <= '0;
      tag_bank_q   <= '0;
      tag_row_q    <= '0;
      tag_group_q  <= '0;
      byte_valid_q <= '0;
      dirty_q      <= '0;
      wb_mask_q    <= '0;
      skip_q       <= '0;
      pin_q        <= '0;
      fill_pend_q  <= '0;
      queued_q     <= '0;
      in_flight_q  <= '0;
      last_alloc_q <= '0;
    end else begin
      tag_valid_q  <= tag_valid_d;
      tag_bank_q   <= tag_bank_d;
      tag_row_q    <= tag_row_d;
      tag_group_q  <= tag_group_d;
      byte_valid_q <= byte_valid_d;
      dirty_q      <= dirty_d;
      wb_mask_q    <= wb_mask_d;
      skip_q       <= skip_d;
      pin_q        <= pin_d;
      fill_pend_q  <= fill_pend_d;
      queued_q     <= queued_d;
      in_flight_q  <= in_flight_d;
      last_alloc_q <= last_alloc_d;
    end
  end

  // check bytes are only read where valid, so they need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      for (int unsigned b = 0; b < BURST_BYTES; b++) begin
        if (dep_sel[c] && dep_mask[b]) begin
          data_q[c][b] <= dep_bytes[b];
        end else if (fill_write[c][b]) begin
          data_q[c][b] <= fill_data_i[b*CHECK_W+:CHECK_W];
        end
      end
    end
  end

  // check bytes of a returned data burst
  check_burst_t look_burst;

  assign look_burst = data_q[look_idx_i];

  always_comb begin
    for (int unsigned w = 0; w < WORDS_PER_BURST; w++) begin
      look_check_o[w] = look_burst[{look_pos_i[POS_W-1:WORD_POS_W], WORD_POS_W'(w)}];
    end
  end

  // write-back data, one cycle after the request
  logic         [    BURST_W-1:0] wb_rd_data_q;
  logic         [BURST_BYTES-1:0] wb_rd_ben_q;
  check_burst_t                   wb_burst;
  byte_mask_t                     wb_ben;

  // the launch stage reads a write-back in the cycle its pick sets the mask
  assign wb_burst = data_q[wb_rd_idx_i];
  assign wb_ben   = wb_mask_d[wb_rd_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_rd_data_q <= '0;
      wb_rd_ben_q  <= '0;
    end else if (wb_rd_en_i) begin
      for (int unsigned b = 0; b < BURST_BYTES; b++) begin
        wb_rd_data_q[b*CHECK_W+:CHECK_W] <= wb_ben[b] ? wb_burst[b] : '0;
      end
      wb_rd_ben_q <= wb_ben;
    end
  end

  assign wb_rd_data_o = wb_rd_data_q;
  assign wb_rd_ben_o  = wb_rd_ben_q;

  // Lookup by index. Each queue entry keeps the cache entry that holds its group, found by one
  // tag compare at insert. The allocation of the registered pick is compared with every queue
  // entry and with both inserts, and the entries that pointed at the evicted group lose their
  // hit. The lookup registered now is used by the next choice, while the pick of this cycle's
  // choice has not reached the cache, so it counts the registered pick as applied.
  logic [NUM_ENTRIES-1:0]                  look_hit_q;
  logic [NUM_ENTRIES-1:0]                  look_hit_d;
  logic [NUM_ENTRIES-1:0][  CBC_IDX_W-1:0] look_idx_q;
  logic [NUM_ENTRIES-1:0][  CBC_IDX_W-1:0] look_idx_d;

  // tag compare of each insert with every cache entry
  logic [NUM_INSERTS-1:0][CBC_ENTRIES-1:0] ins_match;
  logic [NUM_INSERTS-1:0]                  ins_hit;
  logic [NUM_INSERTS-1:0][  CBC_IDX_W-1:0] ins_cidx;
  logic [NUM_INSERTS-1:0][NUM_ENTRIES-1:0] ins_sel;

  always_comb begin
    for (int unsigned n = 0; n < NUM_INSERTS; n++) begin
      for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
        ins_match[n][c] = tag_valid_q[c] && tag_bank_q[c] == ins_bank_i[n][BANK_W-1:0] &&
            tag_row_q[c] == ins_row_i[n][ROW_BITS-1:0] &&
            tag_group_q[c] == ins_slot_i[n][SLOT_W-1:GROUP_LSB];
      end
      ins_hit[n]  = ins_match[n] != '0;
      ins_cidx[n] = encode(ins_match[n]);
      if (pick_alloc && ins_hit[n] && ins_cidx[n] == pick_i.cidx) ins_hit[n] = 1'b0;
      if (pick_alloc && pick_i.bank[BANK_W-1:0] == ins_bank_i[n][BANK_W-1:0] &&
          pick_i.row[ROW_BITS-1:0] == ins_row_i[n][ROW_BITS-1:0] &&
          pick_group == ins_slot_i[n][SLOT_W-1:GROUP_LSB]) begin
        ins_hit[n]  = 1'b1;
        ins_cidx[n] = pick_i.cidx;
      end
      // host lines take the host entries, internal ones the rest
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        ins_sel[n][i] = ins_valid_i[n] && ins_idx_i[n] == QIDX_W'(i) &&
            (i < QUEUE_DEPTH) == (n == 0);
      end
    end
  end

  // current lookup of every queue entry
  logic [NUM_ENTRIES-1:0]                cur_hit;
  logic [NUM_ENTRIES-1:0][CBC_IDX_W-1:0] cur_idx;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      logic new_tag;
      logic evicted;
      new_tag = pick_alloc && pick_i.bank[BANK_W-1:0] == entries_i[i].bank[BANK_W-1:0] &&
          pick_i.row[ROW_BITS-1:0] == entries_i[i].row[ROW_BITS-1:0] &&
          pick_group == entries_i[i].slot[SLOT_W-1:GROUP_LSB];
      evicted = pick_alloc && look_idx_q[i] == pick_i.cidx;
      cur_hit[i] = valid_i[i] && (new_tag || (look_hit_q[i] && !evicted));
      cur_idx[i] = new_tag ? pick_i.cidx : look_idx_q[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      look_hit_d[i] = cur_hit[i];
      look_idx_d[i] = cur_hit[i] ? cur_idx[i] : '0;
      for (int unsigned n = 0; n < NUM_INSERTS; n++) begin
        if (ins_sel[n][i]) begin
          look_hit_d[i] = ins_hit[n];
          look_idx_d[i] = ins_cidx[n];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_hit_q <= '0;
      look_idx_q <= '0;
    end else begin
      look_hit_q <= look_hit_d;
      look_idx_q <= look_idx_d;
    end
  end

  // Replacement: a spare entry first, else round-robin among idle clean ones. The entry of the
  // registered pick counts as pinned or allocated, so that no other line takes it before the
  // pick reaches the state.
  logic [CBC_ENTRIES-1:0] spare;
  logic [CBC_ENTRIES-1:0] idle;
  logic [CBC_ENTRIES-1:0] spare_now;
  logic [CBC_ENTRIES-1:0] idle_now;
  logic [CBC_ENTRIES-1:0] idle_after;
  logic                   alloc_any;
  logic [  CBC_IDX_W-1:0] alloc_idx;

  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      spare[c] = !tag_valid_q[c];
      idle[c] = tag_valid_q[c] && dirty_q[c] == '0 && !queued_q[c] && !in_flight_q[c] &&
          pin_q[c] == '0 && fill_pend_q[c] == '0;
      spare_now[c] = spare[c] && !alloc_sel[c];
      idle_now[c] = idle[c] && !use_sel[c];
      idle_after[c] = idle_now[c] && CBC_IDX_W'(c) > last_alloc_d;
    end
    alloc_any = (spare_now | idle_now) != '0;
    if (spare_now != '0) alloc_idx = lowest(spare_now);
    else if (idle_after != '0) alloc_idx = lowest(idle_after);
    else alloc_idx = lowest(idle_now);
  end

  // lookup per queue entry
  logic [CBC_ENTRIES-1:0][LINES_PER_GROUP-1:0] covered;
  logic [NUM_ENTRIES-1:0]                      hit;
  logic [NUM_ENTRIES-1:0]                      fill;
  logic [NUM_ENTRIES-1:0]                      block;
  logic [NUM_ENTRIES-1:0][      CBC_IDX_W-1:0] idx;

  // A line is covered when each byte is valid or a pending fill will write it. The fill of the
  // registered pick covers its whole entry, and an entry that a write allocates starts empty.
  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      for (int unsigned l = 0; l < LINES_PER_GROUP; l++) begin
        covered[c][l] = 1'b1;
        for (int unsigned b = l * WORDS_PER_LINE; b < (l + 1) * WORDS_PER_LINE; b++) begin
          if (!byte_valid_q[c][b] && skip_q[c][b] >= fill_pend_q[c]) covered[c][l] = 1'b0;
        end
        if (fill_pick_sel[c]) covered[c][l] = 1'b1;
        else if (alloc_sel[c]) covered[c][l] = 1'b0;
      end
    end
  end

  // the registered pick's fill counts, a returning fill does not yet
  logic [CBC_ENTRIES-1:0] pend_full;
  logic [CBC_ENTRIES-1:0] pend_block;

  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      pend_full[c]  = fill_pend_q[c] == PEND_MAX;
      pend_block[c] = pend_full[c] || (fill_pick_sel[c] && fill_pend_q[c] == PEND_MAX - 1'b1);
    end
  end

  // An entry waiting for its merge is not pickable and never blocks. A read
  // that needs a fill on an entry whose fill count is full is held back as
  // blocked until one of those fills returns, but it raises no stall because
  // a write-back cannot help it.
  logic [NUM_ENTRIES-1:0] line_ok;
  logic [NUM_ENTRIES-1:0] read_dir;
  logic [NUM_ENTRIES-1:0] live;
  logic [NUM_ENTRIES-1:0] no_entry;
  logic [NUM_ENTRIES-1:0] fill_held;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      line_ok[i] = cur_hit[i] && covered[cur_idx[i]][entries_i[i].slot[GROUP_LSB-1:0]];
      fill_held[i] = cur_hit[i] && pend_block[cur_idx[i]];
      read_dir[i] = !entries_i[i].write && !entries_i[i].fwd &&
          entries_i[i].etype != ENTRY_CHECK_WB;
      live[i] = valid_i[i] && !entries_i[i].fwd && entries_i[i].phase != BURST_DONE &&
          entries_i[i].rmw != RMW_MERGE;
      hit[i] = cur_hit[i];
      fill[i] = valid_i[i] && read_dir[i] && !line_ok[i];
      no_entry[i] = live[i] && !cur_hit[i] && !alloc_any;
      block[i] = no_entry[i] || (live[i] && fill[i] && fill_held[i]);
      if (!valid_i[i]) idx[i] = '0;
      else if (cur_hit[i]) idx[i] = cur_idx[i];
      else idx[i] = alloc_idx;
    end
  end

  // The stall is built as a choice among three sums by the pick's kind, so that the alloc bit
  // selects once at the end instead of reaching every queue entry ahead of the sum. Without an
  // allocation a queue entry has no entry exactly when its registered lookup missed. With one,
  // it has none unless it takes the new tag or keeps a hit that is not evicted.
  logic [CBC_ENTRIES-1:0] pick_onehot;
  logic [NUM_ENTRIES-1:0] miss_kept;
  logic [NUM_ENTRIES-1:0] miss_alloc;
  logic                   avail_any;
  logic                   avail_other;
  logic                   stall_d;

  always_comb begin
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      pick_onehot[c] = pick_i.cidx == CBC_IDX_W'(c);
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      logic tag_same;
      tag_same = pick_i.bank[BANK_W-1:0] == entries_i[i].bank[BANK_W-1:0] &&
          pick_i.row[ROW_BITS-1:0] == entries_i[i].row[ROW_BITS-1:0] &&
          pick_group == entries_i[i].slot[SLOT_W-1:GROUP_LSB];
      miss_kept[i] = live[i] && !look_hit_q[i];
      miss_alloc[i] = live[i] && !tag_same && (!look_hit_q[i] || look_idx_q[i] == pick_i.cidx);
    end
    avail_any   = (spare | idle) != '0;
    avail_other = ((spare | idle) & ~pick_onehot) != '0;

    if (pick_alloc) stall_d = !avail_other && miss_alloc != '0;
    else if (pick_use) stall_d = !avail_other && !spare[pick_i.cidx] && miss_kept != '0;
    else stall_d = !avail_any && miss_kept != '0;
  end

  // Every pick that allocates or pins issues at least two bursts, so the next pick comes two
  // cycles later and sees it in these registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o   <= '0;
      fill_o  <= '0;
      block_o <= '0;
      idx_o   <= '0;
      stall_o <= 1'b0;
    end else begin
      hit_o   <= hit;
      fill_o  <= fill;
      block_o <= block;
      idx_o   <= idx;
      stall_o <= stall_d;
    end
  end

  // Write-back choice: a dirty entry whose group has no write waiting. The
  // group compare is registered to keep the tag compare off the request
  // path, so a write inserted now holds back a write-back from the next
  // cycle on. Queueing a write-back early is harmless.
  logic     [NUM_ENTRIES-1:0] write_wait;
  logic     [CBC_ENTRIES-1:0] group_wait;
  logic     [CBC_ENTRIES-1:0] group_wait_q;
  logic     [CBC_ENTRIES-1:0] wb_ready_entry;
  logic     [  CBC_IDX_W-1:0] wb_pick_idx;
  logic                       wb_valid_d;
  logic     [  CBC_IDX_W-1:0] wb_idx_d;
  int_req_t                   wb_req_q;
  int_req_t                   wb_req_d;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      write_wait[i] = valid_i[i] && !(entries_i[i].write && entries_i[i].phase == BURST_DONE) &&
          (entries_i[i].etype == ENTRY_WRITE || entries_i[i].etype == ENTRY_RMW ||
           entries_i[i].etype == ENTRY_SCRUB);
    end
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      group_wait[c] = 1'b0;
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        if (cur_hit[i] && cur_idx[i] == CBC_IDX_W'(c) && write_wait[i]) group_wait[c] = 1'b1;
      end
      wb_ready_entry[c] = tag_valid_q[c] && dirty_q[c] != '0 && !queued_q[c] &&
          !in_flight_q[c] && (!group_wait_q[c] || stall_o);
    end
    wb_pick_idx = lowest(wb_ready_entry);
  end

  // A request is loaded only while none is offered, so the entry just taken
  // is marked queued before the next choice and never offered twice.
  always_comb begin
    wb_valid_d = wb_valid_q;
    wb_idx_d   = wb_idx_q;
    wb_req_d   = wb_req_q;
    if (wb_valid_q && wb_ready_i) begin
      wb_valid_d = 1'b0;
    end else if (!wb_valid_q && wb_ready_entry != '0) begin
      wb_valid_d = 1'b1;
      wb_idx_d = wb_pick_idx;
      wb_req_d = '{
          etype: ENTRY_CHECK_WB,
          bank: MAX_BANK_W'(tag_bank_q[wb_pick_idx]),
          row: MAX_ROW_W'(tag_row_q[wb_pick_idx]),
          slot: {tag_group_q[wb_pick_idx], GROUP_LSB'(0)},
          wdb_idx: '0
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_wait_q <= '0;
      wb_valid_q   <= 1'b0;
      wb_idx_q     <= '0;
      wb_req_q     <= '0;
    end else begin
      group_wait_q <= group_wait;
      wb_valid_q   <= wb_valid_d;
      wb_idx_q     <= wb_idx_d;
      wb_req_q     <= wb_req_d;
    end
  end

  assign wb_valid_o = wb_valid_q;
  assign wb_req_o   = wb_req_q;

  // Flush: busy until the queue holds no write, no write waits for its
  // deposit, and no byte is dirty or on its way to the device.
  logic [PIN_W-1:0] wr_open_q;
  logic [PIN_W-1:0] wr_open_d;
  logic             dep_close;
  logic             drained;
  logic             flush_q;
  logic             flush_d;

  assign dep_close = dep_valid_i && dep_unpin_i;
  assign wr_open_d = wr_open_q + PIN_W'(pick_write && !pick_i.check) - PIN_W'(dep_close);

  // a write whose first burst is in the command register counts as open
  always_comb begin
    drained = write_wait == '0 && wr_open_q == '0 && !(pick_write && !pick_i.check) &&
        !wb_valid_q && queued_q == '0 && in_flight_q == '0;
    for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
      if (dirty_q[c] != '0) drained = 1'b0;
    end
  end

  assign flush_d = flush_i || (flush_q && !drained);

  // counters, a cycle after the pick
  logic       pick_hit_q;
  logic       pick_miss_q;
  logic       pick_fill_q;
  logic       pick_wb_q;
  cbc_stats_t stats_q;
  cbc_stats_t stats_d;

  function automatic logic [STATS_W-1:0] count_up(input logic [STATS_W-1:0] count,
                                                  input logic event_seen);
    return (event_seen && count != '1) ? count + 1'b1 : count;
  endfunction

  always_comb begin
    stats_d.hit_count  = count_up(stats_q.hit_count, pick_hit_q);
    stats_d.miss_count = count_up(stats_q.miss_count, pick_miss_q);
    stats_d.fill_count = count_up(stats_q.fill_count, pick_fill_q);
    stats_d.wb_count   = count_up(stats_q.wb_count, pick_wb_q);
    if (stats_clear_i) stats_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q   <= '0;
      flush_q     <= 1'b0;
      pick_hit_q  <= 1'b0;
      pick_miss_q <= 1'b0;
      pick_fill_q <= 1'b0;
      pick_wb_q   <= 1'b0;
      stats_q     <= '0;
    end else begin
      wr_open_q   <= wr_open_d;
      flush_q     <= flush_d;
      pick_hit_q  <= pick_use && !pick_i.alloc;
      pick_miss_q <= pick_alloc;
      pick_fill_q <= pick_fill;
      pick_wb_q   <= pick_wb;
      stats_q     <= stats_d;
    end
  end

  assign flush_busy_o = flush_q;
  assign stats_o      = stats_q;

  logic unused_inputs;
  assign unused_inputs = ^{dep_pos_i[WORD_POS_W-1:0], inval_pos_i[LINE_POS_W-1:0],
                           look_pos_i[WORD_POS_W-1:0], pick_i.qidx, pick_i.rob_idx,
                           pick_i.wdb_idx, pick_i.half, pick_i.last, pick_i.retry, pick_i.etype,
                           entries_i, ins_bank_i, ins_row_i, ins_slot_i};

  // assertions

`ifndef SYNTHESIS
  // whole tag compare, for the checks of the lookup only
  logic [NUM_ENTRIES-1:0] tag_hit;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      tag_hit[i] = 1'b0;
      for (int unsigned c = 0; c < CBC_ENTRIES; c++) begin
        if (valid_i[i] && tag_valid_d[c] && tag_bank_d[c] == entries_i[i].bank[BANK_W-1:0] &&
            tag_row_d[c] == entries_i[i].row[ROW_BITS-1:0] &&
            tag_group_d[c] == entries_i[i].slot[SLOT_W-1:GROUP_LSB])
          tag_hit[i] = 1'b1;
      end
    end
  end
`endif

  `BHM_ASSERT(InsertHost, ins_valid_i[0] |-> 32'(ins_idx_i[0]) < QUEUE_DEPTH)
  `BHM_ASSERT(
      InsertInternal,
      ins_valid_i[1] |-> 32'(ins_idx_i[1]) >= QUEUE_DEPTH && 32'(ins_idx_i[1]) < NUM_ENTRIES)
  `BHM_ASSERT(PickIdxKnown, pick_first |-> !$isunknown(pick_i.cidx))
  `BHM_ASSERT(WbPickNoAlloc, pick_wb |-> !pick_i.alloc)
  `BHM_ASSERT(AllocIdle, pick_alloc |-> spare[pick_i.cidx] || idle[pick_i.cidx])
  `BHM_ASSERT(
      UseHitsTag,
      pick_use && !pick_i.alloc |-> tag_valid_q[pick_i.cidx] && tag_bank_q[pick_i.cidx] == pick_i.bank[BANK_W-1:0] && tag_row_q[pick_i.cidx] == pick_i.row[ROW_BITS-1:0] && tag_group_q[pick_i.cidx] == pick_group)
  `BHM_ASSERT(WbPickQueued, pick_wb |-> queued_q[pick_i.cidx] && !in_flight_q[pick_i.cidx])
  `BHM_ASSERT(WbAckInFlight, wb_ack_valid_i |-> in_flight_q[wb_ack_idx_i])
  `BHM_ASSERT(WbOfferIdle, wb_valid_q |-> !queued_q[wb_idx_q] && !in_flight_q[wb_idx_q])
  `BHM_ASSERT(WbOfferDirty, wb_valid_q |-> tag_valid_q[wb_idx_q] && dirty_q[wb_idx_q] != '0)
  `BHM_ASSERT(WbValidHeld, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_req_o))
  `BHM_ASSERT(WbQueuedOrInFlight, (queued_q & in_flight_q) == '0)
  `BHM_ASSERT(DepositToValid, dep_valid_i |-> tag_valid_q[dep_idx_i])
  `BHM_ASSERT(DepositNotReplaced, dep_valid_i && pick_alloc |-> dep_idx_i != pick_i.cidx)
  `BHM_ASSERT(FillNotReplaced, fill_valid_i && pick_alloc |-> fill_idx_i != pick_i.cidx)
  `BHM_ASSERT(DepositAligned, dep_valid_i |-> dep_pos_i[WORD_POS_W-1:0] == '0)
  `BHM_ASSERT(FillToValid, fill_valid_i |-> tag_valid_q[fill_idx_i])
  `BHM_ASSERT(FillPending, fill_valid_i |-> fill_pend_q[fill_idx_i] != '0)
  `BHM_ASSERT(UnpinToValid, unpin_valid_i |-> tag_valid_q[unpin_idx_i])
  `BHM_ASSERT(InvalToValid, inval_valid_i |-> tag_valid_q[inval_idx_i])
  `BHM_ASSERT(InvalAligned, inval_valid_i |-> inval_pos_i[LINE_POS_W-1:0] == '0)
  `BHM_ASSERT(LookAligned, look_pos_i[WORD_POS_W-1:0] == '0)
  `BHM_ASSERT_KNOWN(WbValidKnown, wb_valid_o)
  `BHM_ASSERT_KNOWN(StallKnown, stall_o)
  `BHM_ASSERT(StallMatchesEntries, stall_d == (no_entry != '0))
  `BHM_ASSERT_KNOWN(FlushBusyKnown, flush_busy_o)
  `BHM_ASSERT(WriteOpenNoUnderflow, dep_close |-> wr_open_q != '0 || (pick_write && !pick_i.check))
  `BHM_ASSERT(WriteOpenNoOverflow, !(wr_open_q == '1 && pick_write && !pick_i.check && !dep_close))
  `BHM_ASSERT(FillHeldBack, pick_fill |-> !pend_full[pick_i.cidx] || fill_sel[pick_i.cidx])
  `BHM_COVER(FlushDone, flush_q && drained)
  `BHM_COVER(FillCountFull, pend_full != '0)

  for (genvar c = 0; c < CBC_ENTRIES; c++) begin : g_entry_checks
    logic [PIN_W:0] pin_up;
    logic [PIN_W:0] pin_down;
    assign pin_up   = {1'b0, pin_q[c]} + (PIN_W + 1)'(use_sel[c]);
    assign pin_down = (PIN_W + 1)'(unpin_sel[c]) + (PIN_W + 1)'(dep_unpin_sel[c]);

    `BHM_ASSERT(PinNoUnderflow, pin_up >= pin_down)
    `BHM_ASSERT(PinNoOverflow, pin_up < pin_down + (PIN_W + 1)'(1 << PIN_W))
    `BHM_ASSERT(FillPendNoUnderflow, !(fill_sel[c] && !fill_pick_sel[c] && fill_pend_q[c] == '0))
    `BHM_ASSERT(FillPendNoOverflow, !(fill_pick_sel[c] && !fill_sel[c] && fill_pend_q[c] == '1))
    `BHM_ASSERT(FillPendWithinPins, PIN_W'(fill_pend_q[c]) <= pin_q[c])
    `BHM_ASSERT(InFlightValid, in_flight_q[c] || queued_q[c] |-> tag_valid_q[c])
    `BHM_ASSERT(DirtyIsValid, (dirty_q[c] & ~byte_valid_q[c]) == '0)

    for (genvar b = 0; b < BURST_BYTES; b++) begin : g_byte_checks
      `BHM_ASSERT(SkipWithinPending, skip_q[c][b] <= fill_pend_q[c])
    end

    for (genvar d = c + 1; d < CBC_ENTRIES; d++) begin : g_unique
      `BHM_ASSERT(TagUnique,
                  !(tag_valid_q[c] && tag_valid_q[d] && tag_bank_q[c] == tag_bank_q[d] &&
                    tag_row_q[c] == tag_row_q[d] && tag_group_q[c] == tag_group_q[d]))
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_queue_checks
    `BHM_ASSERT(CheckWbHits,
                valid_i[i] && entries_i[i].etype == ENTRY_CHECK_WB &&
                entries_i[i].phase != BURST_DONE |-> cur_hit[i])
    // the lookup counts the registered pick, so it matches the tags of the next state
    `BHM_ASSERT(LookupHitsTag, cur_hit[i] == tag_hit[i])
    `BHM_ASSERT(LookupIndexTag,
                cur_hit[i] |-> tag_valid_d[cur_idx[i]] &&
                tag_bank_d[cur_idx[i]] == entries_i[i].bank[BANK_W-1:0] &&
                tag_row_d[cur_idx[i]] == entries_i[i].row[ROW_BITS-1:0] &&
                tag_group_d[cur_idx[i]] == entries_i[i].slot[SLOT_W-1:GROUP_LSB])
    `BHM_ASSERT(InsertIntoFree, ins_sel[0][i] || ins_sel[1][i] |-> !valid_i[i])
    `BHM_ASSERT(InsertAnnounced,
                valid_i[i] && !$past(valid_i[i]) |-> $past(ins_sel[0][i] || ins_sel[1][i]))
  end

endmodule
