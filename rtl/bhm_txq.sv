`include "bhm_assert.svh"

module bhm_txq
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS = 14,
    parameter int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input cfg_sched_t cfg_sched_i,

    // line requests
    input  logic      ins_valid_i,
    input  line_req_t ins_req_i,
    output logic      ins_ready_o,

    // internal entries: check-burst write-backs and scrub lines
    input  logic     int_valid_i,
    input  int_req_t int_req_i,
    output logic     int_ready_o,

    // commands chosen this cycle
    input row_cmd_t                     row_cmd_i,
    input col_issue_t                   col_issue_i,
    input col_issue_t                   auto_col_i,
    input logic       [NUM_ENTRIES-1:0] issue_entry_i,

    // open-row table
    input logic [NUM_BANKS-1:0]               bank_open_i,
    input logic [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_i,

    // read data returned
    input logic                    rd_done_valid_i,
    input logic       [QIDX_W-1:0] rd_done_qidx_i,
    input rd_result_e              rd_done_result_i,

    // old line merged into the write buffer
    input logic              merge_done_valid_i,
    input logic [QIDX_W-1:0] merge_done_qidx_i,

    output logic [NUM_BANKS-1:0] queued_hits_o,
    output logic [NUM_BANKS-1:0] queued_any_o,

    // queue state for the scheduler
    output logic       [NUM_ENTRIES-1:0]                  valid_o,
    output txq_entry_t [NUM_ENTRIES-1:0]                  entries_o,
    output logic       [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_o,
    output logic       [NUM_ENTRIES-1:0]                  head_o,
    output logic       [     QIDX_W-1:0]                  wr_pending_o,
    output logic                                          ins_event_valid_o,
    output logic       [ MAX_BANK_W-1:0]                  ins_event_bank_o,
    output logic       [  MAX_ROW_W-1:0]                  ins_event_row_o,
    output logic                                          ins_event_conflict_o,

    // entries taken by this cycle's inserts
    output logic              ins_fire_o,
    output logic [QIDX_W-1:0] ins_slot_o,
    output logic              int_fire_o,
    output logic [QIDX_W-1:0] int_slot_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned HOST_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned INT_W = $clog2(INT_ENTRIES);
  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int unsigned COUNT_W = $clog2(NUM_ENTRIES + 1);
  localparam int unsigned AGE_W = 12;
  localparam int unsigned GROUP_LSB = 2;

  // vectors read by an index are padded to its full range with zeros, so that no read passes
  // the last entry and every simulator and the netlist give the same value
  localparam int unsigned ENTRY_SPAN = 1 << ENTRY_W;
  localparam int unsigned QIDX_SPAN = 1 << QIDX_W;

  `BHM_ASSERT_INIT(QueueDepthLegal, QUEUE_DEPTH == 32 || QUEUE_DEPTH == 64)
  `BHM_ASSERT_INIT(QueueBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)
  `BHM_ASSERT_INIT(QueueRowBitsLegal, ROW_BITS >= 13 && ROW_BITS <= MAX_ROW_W)
  `BHM_ASSERT_INIT(QueueIndexFits, NUM_ENTRIES <= (1 << QIDX_W))

  // entry state
  logic       [NUM_ENTRIES-1:0]              valid_q;
  logic       [NUM_ENTRIES-1:0]              valid_d;
  txq_entry_t [NUM_ENTRIES-1:0]              entry_q;
  txq_entry_t [NUM_ENTRIES-1:0]              entry_d;
  logic       [NUM_ENTRIES-1:0]              pred_valid_q;
  logic       [NUM_ENTRIES-1:0]              pred_valid_d;
  logic       [NUM_ENTRIES-1:0][ QIDX_W-1:0] pred_idx_q;
  logic       [NUM_ENTRIES-1:0][ QIDX_W-1:0] pred_idx_d;
  logic       [NUM_ENTRIES-1:0]              tail_q;
  logic       [NUM_ENTRIES-1:0]              tail_d;
  logic       [NUM_ENTRIES-1:0]              write_tail_q;
  logic       [NUM_ENTRIES-1:0]              write_tail_d;
  logic       [NUM_ENTRIES-1:0]              done_q;
  logic       [NUM_ENTRIES-1:0]              done_d;
  logic       [NUM_ENTRIES-1:0][ QIDX_W-1:0] fwd_src_q;
  logic       [NUM_ENTRIES-1:0][ QIDX_W-1:0] fwd_src_d;
  logic       [NUM_ENTRIES-1:0][COUNT_W-1:0] fwd_count_q;
  logic       [NUM_ENTRIES-1:0][COUNT_W-1:0] fwd_count_d;
  logic       [NUM_ENTRIES-1:0][  AGE_W-1:0] age_q;
  logic       [NUM_ENTRIES-1:0][  AGE_W-1:0] age_d;
  logic       [  NUM_BANKS-1:0]              closing_q;
  logic       [  NUM_BANKS-1:0]              closing_d;
  logic       [     QIDX_W-1:0]              wr_pending_q;
  logic                                      ins_ready_q;
  logic                                      wb_ok_q;
  logic                                      scrub_ok_q;

  // command decode
  logic       [     BANK_W-1:0]              col_bank;
  logic                                      is_auto;
  logic                                      is_col;
  logic                                      col_is_write;
  logic                                      col_is_fwd;

  // auto-precharge follows every column command the tracker sees, replayed ones included
  assign col_bank     = auto_col_i.bank[BANK_W-1:0];
  assign is_auto      = auto_col_i.op == COL_RDA || auto_col_i.op == COL_WRA;
  assign is_col       = col_issue_i.op != COL_NOP;
  assign col_is_fwd   = col_issue_i.op == COL_FWD;
  assign col_is_write = col_issue_i.op == COL_WR || col_issue_i.op == COL_WRA;

  // ACT, PRE, PREA and REF reach the hit bits a cycle late, to keep the row pick
  // off this path. A column command still needs its bank open and tRCD met in
  // the tracker, so the stale cycle cannot send one to a closed or reopened row.
  logic                row_act_q;
  logic                row_pre_q;
  logic                row_close_all_q;
  logic [  BANK_W-1:0] row_bank_q;
  logic [ROW_BITS-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_act_q       <= 1'b0;
      row_pre_q       <= 1'b0;
      row_close_all_q <= 1'b0;
      row_bank_q      <= '0;
      row_q           <= '0;
    end else begin
      row_act_q       <= row_cmd_i.op == ROW_ACT;
      row_pre_q       <= row_cmd_i.op == ROW_PRE;
      row_close_all_q <= row_cmd_i.op == ROW_PREA || row_cmd_i.op == ROW_REF;
      row_bank_q      <= row_cmd_i.bank[BANK_W-1:0];
      row_q           <= row_cmd_i.row[ROW_BITS-1:0];
    end
  end

  logic [NUM_ENTRIES-1:0] row_hit_next;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      row_hit_next[i] = entry_q[i].row_hit;
      if (row_close_all_q) begin
        row_hit_next[i] = 1'b0;
      end else if (row_pre_q && entry_q[i].bank[BANK_W-1:0] == row_bank_q) begin
        row_hit_next[i] = 1'b0;
      end else if (row_act_q && entry_q[i].bank[BANK_W-1:0] == row_bank_q) begin
        row_hit_next[i] = entry_q[i].row[ROW_BITS-1:0] == row_q;
      end
    end
  end

  // read results and merges
  logic [NUM_ENTRIES-1:0] rd_done_hit;
  logic [NUM_ENTRIES-1:0] merge_done_hit;
  logic                   result_final;
  logic                   result_retry;
  logic                   result_merge;

  assign result_final = rd_done_result_i == RD_FINAL;
  assign result_retry = rd_done_result_i == RD_RETRY;
  assign result_merge = rd_done_result_i == RD_MERGE;

  // retirement
  logic [NUM_ENTRIES-1:0] retire;
  logic [NUM_ENTRIES-1:0] live;
  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] write_vector;
  logic [NUM_ENTRIES-1:0] in_cam;
  logic [NUM_ENTRIES-1:0] scrub_vector;
  logic [ ENTRY_SPAN-1:0] retire_span;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      rd_done_hit[i] = rd_done_valid_i && 32'(rd_done_qidx_i) == i;
      merge_done_hit[i] = merge_done_valid_i && 32'(merge_done_qidx_i) == i;
      pending[i] = valid_q[i] && entry_q[i].phase != BURST_DONE;
      write_vector[i] = entry_q[i].write;
      scrub_vector[i] = valid_q[i] && entry_q[i].etype == ENTRY_SCRUB;
      if (entry_q[i].write) begin
        retire[i] = valid_q[i] && entry_q[i].phase == BURST_DONE;
      end else begin
        retire[i] = valid_q[i] && done_q[i] && !pred_valid_q[i];
      end
      live[i]   = valid_q[i] && !retire[i];
      in_cam[i] = live[i] && entry_q[i].etype != ENTRY_CHECK_WB;
    end
  end

  assign retire_span = ENTRY_SPAN'(retire);

  // host allocation, the lowest free entry
  logic                   ins_fire;
  logic [QUEUE_DEPTH-1:0] alloc_host_onehot;
  logic [     HOST_W-1:0] alloc_host;
  logic [     QIDX_W-1:0] alloc_idx;

  assign alloc_host_onehot = QUEUE_DEPTH'(lowest_onehot(LOWEST_W'(~valid_q[QUEUE_DEPTH-1:0])));

  always_comb begin
    alloc_host = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      alloc_host = alloc_host | ({HOST_W{alloc_host_onehot[i]}} & HOST_W'(i));
    end
  end

  // internal allocation; a scrub line takes the insert cycle, a write-back shares it
  logic                   int_scrub;
  logic                   int_fire;
  logic                   scrub_fire;
  logic                   wb_fire;
  logic [INT_ENTRIES-1:0] alloc_int_onehot;
  logic [      INT_W-1:0] alloc_int;
  logic [     QIDX_W-1:0] alloc_int_idx;

  assign alloc_int_onehot = INT_ENTRIES'(lowest_onehot(
      LOWEST_W'(~valid_q[NUM_ENTRIES-1:QUEUE_DEPTH])
  ));

  always_comb begin
    alloc_int = '0;
    for (int unsigned i = 0; i < INT_ENTRIES; i++) begin
      alloc_int = alloc_int | ({INT_W{alloc_int_onehot[i]}} & INT_W'(i));
    end
  end

  assign int_scrub     = int_req_i.etype == ENTRY_SCRUB;
  assign int_ready_o   = int_scrub ? scrub_ok_q : wb_ok_q;
  assign int_fire      = int_valid_i && int_ready_o;
  assign scrub_fire    = int_fire && int_scrub;
  assign wb_fire       = int_fire && !int_scrub;
  assign alloc_int_idx = QIDX_W'(QUEUE_DEPTH) + QIDX_W'(alloc_int);
  assign ins_ready_o   = ins_ready_q && !scrub_fire;
  assign alloc_idx     = QIDX_W'(alloc_host);
  assign ins_fire      = ins_valid_i && ins_ready_o;
  assign ins_fire_o    = ins_fire;
  assign ins_slot_o    = alloc_idx;
  assign int_fire_o    = int_fire;
  assign int_slot_o    = alloc_int_idx;

  // line of the ordered insert, a host line or a scrub line
  logic                cam_fire;
  logic                cam_write;
  logic [  BANK_W-1:0] key_bank;
  logic [ROW_BITS-1:0] key_row;

  assign cam_fire  = ins_fire || scrub_fire;
  assign cam_write = scrub_fire || ins_req_i.write;
  assign key_bank  = scrub_fire ? int_req_i.bank[BANK_W-1:0] : ins_req_i.bank[BANK_W-1:0];
  assign key_row   = scrub_fire ? int_req_i.row[ROW_BITS-1:0] : ins_req_i.row[ROW_BITS-1:0];

  // Line and check-group match. A host line and a scrub line never insert in the same cycle,
  // so each request is compared with every entry on its own, and the host compare does not
  // wait for the internal request and the select between the two.
  localparam int unsigned KEY_HOST = 0;
  localparam int unsigned KEY_INT = 1;
  localparam int unsigned NUM_KEYS = 2;

  logic [NUM_KEYS-1:0][     BANK_W-1:0] keys_bank;
  logic [NUM_KEYS-1:0][   ROW_BITS-1:0] keys_row;
  logic [NUM_KEYS-1:0][     SLOT_W-1:0] keys_slot;
  logic [NUM_KEYS-1:0][NUM_ENTRIES-1:0] keys_group;
  logic [NUM_KEYS-1:0][NUM_ENTRIES-1:0] keys_pred;
  logic [NUM_KEYS-1:0][NUM_ENTRIES-1:0] keys_last_write;
  logic [NUM_KEYS-1:0][     QIDX_W-1:0] keys_pred_idx;
  logic [NUM_KEYS-1:0][     QIDX_W-1:0] keys_last_write_idx;

  assign keys_bank = {int_req_i.bank[BANK_W-1:0], ins_req_i.bank[BANK_W-1:0]};
  assign keys_row  = {int_req_i.row[ROW_BITS-1:0], ins_req_i.row[ROW_BITS-1:0]};
  assign keys_slot = {int_req_i.slot, ins_req_i.slot};

  always_comb begin
    for (int unsigned k = 0; k < NUM_KEYS; k++) begin
      keys_pred_idx[k]       = '0;
      keys_last_write_idx[k] = '0;
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        logic line;
        keys_group[k][i] = in_cam[i] &&
            entry_q[i].bank[BANK_W-1:0] == keys_bank[k] &&
            entry_q[i].row[ROW_BITS-1:0] == keys_row[k] &&
            entry_q[i].slot[SLOT_W-1:GROUP_LSB] == keys_slot[k][SLOT_W-1:GROUP_LSB];
        line = keys_group[k][i] && entry_q[i].slot[GROUP_LSB-1:0] == keys_slot[k][GROUP_LSB-1:0];
        keys_pred[k][i] = line && tail_q[i];
        keys_last_write[k][i] = line && write_tail_q[i];
        keys_pred_idx[k] = keys_pred_idx[k] | ({QIDX_W{keys_pred[k][i]}} & QIDX_W'(i));
        keys_last_write_idx[k] = keys_last_write_idx[k] |
            ({QIDX_W{keys_last_write[k][i]}} & QIDX_W'(i));
      end
    end
  end

  // match of the ordered insert
  logic [NUM_ENTRIES-1:0] pred_onehot;
  logic [NUM_ENTRIES-1:0] last_write_onehot;
  logic [     QIDX_W-1:0] pred_new_idx;
  logic [     QIDX_W-1:0] last_write_idx;

  assign pred_onehot = scrub_fire ? keys_pred[KEY_INT] : keys_pred[KEY_HOST];
  assign last_write_onehot = scrub_fire ? keys_last_write[KEY_INT] : keys_last_write[KEY_HOST];
  assign pred_new_idx = scrub_fire ? keys_pred_idx[KEY_INT] : keys_pred_idx[KEY_HOST];
  assign last_write_idx = scrub_fire ? keys_last_write_idx[KEY_INT] : keys_last_write_idx[KEY_HOST];

  // buffer slot of the host line's last write
  logic [WDB_IDX_W-1:0] last_write_wdb;

  always_comb begin
    last_write_wdb = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      last_write_wdb = last_write_wdb |
          ({WDB_IDX_W{keys_last_write[KEY_HOST][i]}} & entry_q[i].wdb_idx);
    end
  end

  // A read attaches to a fully strobed write that has not started. The last write of a line is
  // one entry at most, so the attach is formed per entry from that entry's own state, without
  // waiting for the index and flags gathered from all of them.
  logic                   ins_full;
  logic                   ins_whole;
  logic                   ins_attach;
  logic                   ins_pred;
  logic [NUM_ENTRIES-1:0] attach_to;

  assign ins_whole = ins_req_i.word_part == '0;
  assign ins_full  = (&ins_req_i.word_full) && ins_whole;
  assign ins_pred  = keys_pred[KEY_HOST] != '0;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      attach_to[i] = ins_fire && !ins_req_i.write && keys_last_write[KEY_HOST][i] && entry_q[i].full &&
          entry_q[i].phase == BURST_DATA0;
    end
  end

  assign ins_attach = attach_to != '0;

  // row hits of the new lines
  logic ins_hit;
  logic ins_conflict;
  logic int_hit;

  always_comb begin
    ins_hit = bank_open_i[keys_bank[KEY_HOST]] && !closing_q[keys_bank[KEY_HOST]] &&
        open_row_i[keys_bank[KEY_HOST]] == keys_row[KEY_HOST];
    ins_conflict = bank_open_i[key_bank] && open_row_i[key_bank] != key_row;
    int_hit = bank_open_i[int_req_i.bank[BANK_W-1:0]] &&
        !closing_q[int_req_i.bank[BANK_W-1:0]] &&
        open_row_i[int_req_i.bank[BANK_W-1:0]] == int_req_i.row[ROW_BITS-1:0];
  end

  // host entry: a read, a whole-word write or a read-modify-write, which starts with its read
  txq_entry_t ins_entry;

  always_comb begin
    ins_entry = '0;
    if (!ins_req_i.write) ins_entry.etype = ENTRY_READ;
    else if (ins_whole) ins_entry.etype = ENTRY_WRITE;
    else ins_entry.etype = ENTRY_RMW;
    ins_entry.write = ins_req_i.write && ins_whole;
    ins_entry.full = ins_req_i.write && ins_full;
    ins_entry.fwd = ins_attach;
    ins_entry.row_hit = ins_hit;
    ins_entry.check_shared = keys_group[KEY_HOST] != '0;
    ins_entry.phase = BURST_DATA0;
    ins_entry.rmw = ins_req_i.write && !ins_whole ? RMW_READ : RMW_NONE;
    ins_entry.bank = MAX_BANK_W'(ins_req_i.bank[BANK_W-1:0]);
    ins_entry.row = MAX_ROW_W'(ins_req_i.row[ROW_BITS-1:0]);
    ins_entry.slot = ins_req_i.slot;
    ins_entry.rob_idx = ins_req_i.rob_idx;
    ins_entry.wdb_idx = ins_attach ? last_write_wdb : ins_req_i.wdb_idx;
  end

  // internal entry: a write-back is a single write, a scrub line starts with its read
  txq_entry_t int_entry;

  always_comb begin
    int_entry = '0;
    int_entry.etype = int_scrub ? ENTRY_SCRUB : ENTRY_CHECK_WB;
    int_entry.write = !int_scrub;
    int_entry.row_hit = int_hit;
    int_entry.check_shared = int_scrub && keys_group[KEY_INT] != '0;
    int_entry.phase = BURST_DATA0;
    int_entry.rmw = int_scrub ? RMW_READ : RMW_NONE;
    int_entry.bank = MAX_BANK_W'(int_req_i.bank[BANK_W-1:0]);
    int_entry.row = MAX_ROW_W'(int_req_i.row[ROW_BITS-1:0]);
    int_entry.slot = int_req_i.slot;
    int_entry.wdb_idx = int_req_i.wdb_idx;
  end

  logic [QIDX_SPAN-1:0][QIDX_W-1:0] fwd_src_span;

  assign fwd_src_span = $bits(fwd_src_span)'(fwd_src_q);

  // Forwarding is settled from the registered commands. A write whose first burst reaches the
  // queue in the cycle a read attaches to it, or in the cycle after, was chosen before the
  // attach and is no source, so the attach is undone and the read waits behind the write like
  // any other. The read is not offered to stage 1 before the second of these cycles ends.
  logic                   issue_q;
  logic                   issue_fwd_last_q;
  logic                   issue_write_first_q;
  logic                   issue_auto_q;
  logic [     BANK_W-1:0] issue_bank_q;
  logic [     QIDX_W-1:0] issue_entry_q;
  logic                   attach_q;
  logic [     QIDX_W-1:0] attach_entry_q;
  logic [     QIDX_W-1:0] attach_src_q;
  logic                   fwd_release;
  logic [     QIDX_W-1:0] fwd_release_src;
  logic                   attach_cancel;
  logic                   attach_late;

  // the read whose attach is undone, one-hot, settled before the register so that the
  // compare stays off the ready flags that the picks read
  logic [NUM_ENTRIES-1:0] attach_undo_q;
  logic                   attach_undo_d;

  assign fwd_release = issue_q && issue_fwd_last_q;
  assign fwd_release_src = fwd_src_span[issue_entry_q];
  assign attach_cancel   = attach_q && issue_q && issue_write_first_q &&
      issue_entry_q == attach_src_q;
  assign attach_undo_d = ins_attach && is_col && col_is_write && col_issue_i.first &&
      col_issue_i.qidx == keys_last_write_idx[KEY_HOST];
  assign attach_late = attach_q && is_col && col_is_write && col_issue_i.first &&
      col_issue_i.qidx == attach_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q             <= 1'b0;
      issue_fwd_last_q    <= 1'b0;
      issue_write_first_q <= 1'b0;
      issue_auto_q        <= 1'b0;
      issue_bank_q        <= '0;
      issue_entry_q       <= '0;
      attach_q            <= 1'b0;
      attach_entry_q      <= '0;
      attach_src_q        <= '0;
      attach_undo_q       <= '0;
    end else begin
      issue_q             <= is_col;
      issue_fwd_last_q    <= col_is_fwd && col_issue_i.last;
      issue_write_first_q <= col_is_write && col_issue_i.first;
      issue_auto_q        <= is_auto;
      issue_bank_q        <= col_bank;
      issue_entry_q       <= col_issue_i.qidx;
      attach_q            <= ins_attach;
      attach_entry_q      <= alloc_idx;
      attach_src_q        <= last_write_idx;
      attach_undo_q       <= attach_undo_d ? NUM_ENTRIES'(1) << alloc_idx : '0;
    end
  end

  // Forward counts. An attach is held in a flag of its own for a cycle and added to the count
  // in the next, so that the attach goes straight to a register and the adder sees registered
  // terms only. The count of attached reads is the sum of the two.
  logic [NUM_ENTRIES-1:0]              fwd_added_q;
  logic [NUM_ENTRIES-1:0]              fwd_added_d;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] fwd_count_next;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      logic [1:0] drop;
      drop = 2'(fwd_release && 32'(fwd_release_src) == i) +
          2'(attach_cancel && 32'(attach_src_q) == i) + 2'(attach_late && 32'(attach_src_q) == i);
      fwd_count_next[i] = fwd_count_q[i] + COUNT_W'(fwd_added_q[i]) - COUNT_W'(drop);
    end
  end

  // Entries taken by the inserts, one-hot. The hit of a new line is cleared by an auto-precharge
  // of its bank in the same way as that of a held line, each from its own bank compare, so the
  // compare does not wait for the insert select.
  logic [NUM_ENTRIES-1:0] ins_at;
  logic [NUM_ENTRIES-1:0] int_at;
  logic [NUM_ENTRIES-1:0] auto_close;
  logic                   ins_auto_close;
  logic                   int_auto_close;

  assign ins_at = ins_fire ? NUM_ENTRIES'(alloc_host_onehot) : '0;
  assign int_at = int_fire ? {alloc_int_onehot, QUEUE_DEPTH'(0)} : '0;
  assign ins_auto_close = issue_auto_q && ins_req_i.bank[BANK_W-1:0] == issue_bank_q;
  assign int_auto_close = issue_auto_q && int_req_i.bank[BANK_W-1:0] == issue_bank_q;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      auto_close[i] = issue_auto_q && entry_q[i].bank[BANK_W-1:0] == issue_bank_q;
    end
  end

  // next state
  always_comb begin
    valid_d      = valid_q;
    entry_d      = entry_q;
    pred_valid_d = pred_valid_q;
    pred_idx_d   = pred_idx_q;
    tail_d       = tail_q;
    write_tail_d = write_tail_q;
    done_d       = done_q;
    fwd_src_d    = fwd_src_q;
    fwd_count_d  = fwd_count_q;
    age_d        = age_q;

    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (retire[i]) valid_d[i] = 1'b0;
      pred_valid_d[i] = pred_valid_q[i] && !retire_span[pred_idx_q[i][ENTRY_W-1:0]];
      if (age_q[i] != '1) age_d[i] = age_q[i] + 1'b1;
      entry_d[i].row_hit = row_hit_next[i];

      if (issue_entry_i[i]) begin
        entry_d[i].phase = col_issue_i.last ? BURST_DONE : BURST_DATA1;
      end

      // a failed decode reads the line again, a merged line turns into a write
      if (rd_done_hit[i]) begin
        if (result_final) done_d[i] = 1'b1;
        if (result_retry) begin
          entry_d[i].phase   = BURST_DATA0;
          entry_d[i].retried = 1'b1;
        end
        if (result_merge) entry_d[i].rmw = RMW_MERGE;
      end
      if (merge_done_hit[i]) begin
        entry_d[i].rmw   = RMW_WRITE;
        entry_d[i].write = 1'b1;
        entry_d[i].phase = BURST_DATA0;
      end

      fwd_count_d[i] = fwd_count_next[i];
      fwd_added_d[i] = attach_to[i];
      if (attach_cancel && 32'(attach_entry_q) == i) entry_d[i].fwd = 1'b0;
      if (attach_late && 32'(attach_entry_q) == i) entry_d[i].fwd = 1'b0;

      if (cam_fire && pred_onehot[i]) tail_d[i] = 1'b0;
      if (cam_fire && cam_write && last_write_onehot[i]) write_tail_d[i] = 1'b0;
      entry_d[i].starving = age_q[i] >= cfg_sched_i.age_cap;
      if (auto_close[i]) entry_d[i].row_hit = 1'b0;

      if (ins_at[i]) begin
        valid_d[i]         = 1'b1;
        entry_d[i]         = ins_entry;
        entry_d[i].row_hit = ins_entry.row_hit && !ins_auto_close;
        pred_valid_d[i]    = ins_pred;
        pred_idx_d[i]      = keys_pred_idx[KEY_HOST];
        tail_d[i]          = 1'b1;
        write_tail_d[i]    = ins_req_i.write;
        done_d[i]          = 1'b0;
        fwd_src_d[i]       = keys_last_write_idx[KEY_HOST];
        fwd_count_d[i]     = '0;
        fwd_added_d[i]     = 1'b0;
        age_d[i]           = '0;
      end

      if (int_at[i]) begin
        valid_d[i]         = 1'b1;
        entry_d[i]         = int_entry;
        entry_d[i].row_hit = int_entry.row_hit && !int_auto_close;
        pred_valid_d[i]    = int_scrub && keys_pred[KEY_INT] != '0;
        pred_idx_d[i]      = pred_new_idx;
        tail_d[i]          = int_scrub;
        write_tail_d[i]    = int_scrub;
        done_d[i]          = 1'b0;
        fwd_src_d[i]       = '0;
        fwd_count_d[i]     = '0;
        fwd_added_d[i]     = 1'b0;
        age_d[i]           = '0;
      end
    end
  end

  // banks closing on auto-precharge still show open in the table; the RDA or WRA
  // is taken a cycle late, off the pick path, and a line inserted in that cycle
  // has its hit cleared together with the others
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      closing_d[b] = closing_q[b] && bank_open_i[b];
      if (issue_auto_q && 32'(issue_bank_q) == b) closing_d[b] = 1'b1;
      if (row_act_q && 32'(row_bank_q) == b) closing_d[b] = 1'b0;
    end
  end

  // pending write count: whole-word writes and write-backs from their insert,
  // read-modify-writes and scrub lines from their merge, each to its last write burst
  logic [QIDX_W-1:0] wr_pending_d;

  always_comb begin
    wr_pending_d = wr_pending_q;
    if (ins_fire && ins_req_i.write && ins_whole) wr_pending_d = wr_pending_d + 1'b1;
    if (wb_fire) wr_pending_d = wr_pending_d + 1'b1;
    if (merge_done_valid_i) wr_pending_d = wr_pending_d + 1'b1;
    if (col_is_write && col_issue_i.last) wr_pending_d = wr_pending_d - 1'b1;
  end

  // internal pool readiness, from the next state
  logic [INT_ENTRIES-1:0] int_free_d;
  logic                   scrub_held_d;

  always_comb begin
    int_free_d   = ~valid_d[NUM_ENTRIES-1:QUEUE_DEPTH];
    scrub_held_d = 1'b0;
    for (int unsigned i = QUEUE_DEPTH; i < NUM_ENTRIES; i++) begin
      if (valid_d[i] && entry_d[i].etype == ENTRY_SCRUB) scrub_held_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      entry_q      <= '0;
      pred_valid_q <= '0;
      pred_idx_q   <= '0;
      tail_q       <= '0;
      write_tail_q <= '0;
      done_q       <= '0;
      fwd_src_q    <= '0;
      fwd_count_q  <= '0;
      fwd_added_q  <= '0;
      age_q        <= '0;
      closing_q    <= '0;
      wr_pending_q <= '0;
      ins_ready_q  <= 1'b0;
      wb_ok_q      <= 1'b0;
      scrub_ok_q   <= 1'b0;
    end else begin
      valid_q      <= valid_d;
      entry_q      <= entry_d;
      pred_valid_q <= pred_valid_d;
      pred_idx_q   <= pred_idx_d;
      tail_q       <= tail_d;
      write_tail_q <= write_tail_d;
      done_q       <= done_d;
      fwd_src_q    <= fwd_src_d;
      fwd_count_q  <= fwd_count_d;
      fwd_added_q  <= fwd_added_d;
      age_q        <= age_d;
      closing_q    <= closing_d;
      wr_pending_q <= wr_pending_d;
      ins_ready_q  <= valid_d[QUEUE_DEPTH-1:0] != '1;
      wb_ok_q      <= int_free_d != '0;
      // at least two free, so a scrub line always leaves room for a write-back
      scrub_ok_q   <= (int_free_d & (int_free_d - 1'b1)) != '0 && !scrub_held_d;
    end
  end

  // insert event for the page policy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_event_valid_o    <= 1'b0;
      ins_event_bank_o     <= '0;
      ins_event_row_o      <= '0;
      ins_event_conflict_o <= 1'b0;
    end else begin
      ins_event_valid_o    <= cam_fire;
      ins_event_bank_o     <= MAX_BANK_W'(key_bank);
      ins_event_row_o      <= MAX_ROW_W'(key_row);
      ins_event_conflict_o <= ins_conflict;
    end
  end

  // age order; a write-back inserted with a host line counts as the older
  logic [NUM_ENTRIES-1:0] alloc_vector;

  assign alloc_vector = ins_at | int_at;

  bhm_age_matrix #(
      .N(NUM_ENTRIES)
  ) u_age (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(alloc_vector),
      .req_i(pending),
      .oldest_o(head_o),
      .older_o(older_o)
  );

  // The bank of every entry is also kept decoded, from its insert, so that the bank summaries
  // read flops of their own and not the bank fields that the scheduler's masks load heavily.
  logic [NUM_ENTRIES-1:0][NUM_BANKS-1:0] bank_onehot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_onehot_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        if (ins_at[i]) bank_onehot_q[i] <= NUM_BANKS'(1) << ins_req_i.bank[BANK_W-1:0];
        else if (int_at[i]) bank_onehot_q[i] <= NUM_BANKS'(1) << int_req_i.bank[BANK_W-1:0];
      end
    end
  end

  // bank summaries
  always_comb begin
    queued_hits_o = '0;
    queued_any_o  = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (pending[i]) begin
        queued_any_o = queued_any_o | bank_onehot_q[i];
        if (entry_q[i].row_hit) queued_hits_o = queued_hits_o | bank_onehot_q[i];
      end
    end

    // patch the bank of the lagging row command. An ACT is taken to make a hit
    // in its bank whenever the bank has queued lines, which errs towards hits when
    // the ACT came from the deadline queue.
    if (row_close_all_q) queued_hits_o = '0;
    else if (row_pre_q) queued_hits_o[row_bank_q] = 1'b0;
    else if (row_act_q) queued_hits_o[row_bank_q] = queued_any_o[row_bank_q];
  end

  assign valid_o = valid_q;
  // ready follows the registered dependencies, with an attach being undone
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      entries_o[i] = entry_q[i];
      if (entry_q[i].write) begin
        entries_o[i].ready = !pred_valid_q[i] && fwd_count_q[i] == '0 && !fwd_added_q[i];
      end else begin
        entries_o[i].fwd   = entry_q[i].fwd && !attach_undo_q[i];
        entries_o[i].ready = entries_o[i].fwd || !pred_valid_q[i];
      end
    end
  end
  assign wr_pending_o = wr_pending_q;

  logic unused_inputs;
  assign unused_inputs = ^{ins_req_i.bank, ins_req_i.row, int_req_i.bank, int_req_i.row, cfg_sched_i, row_cmd_i.par, col_issue_i.col, col_issue_i.rob_idx,
                           col_issue_i.wdb_idx, col_issue_i.half, col_issue_i.bank,
                           col_issue_i.check, col_issue_i.alloc, col_issue_i.retry,
                           col_issue_i.etype, col_issue_i.cidx, col_issue_i.row, auto_col_i.col,
                           auto_col_i.qidx, auto_col_i.rob_idx, auto_col_i.wdb_idx,
                           auto_col_i.half, auto_col_i.last, auto_col_i.bank, auto_col_i.first,
                           auto_col_i.check, auto_col_i.alloc, auto_col_i.retry,
                           auto_col_i.etype, auto_col_i.cidx, auto_col_i.row};

  logic [    ENTRY_W-1:0] issue_idx;
  logic [    ENTRY_W-1:0] done_idx;
  logic [    ENTRY_W-1:0] merge_idx;
  logic                   issue_rmw_read;
  logic                   done_rmw;
  logic [NUM_ENTRIES-1:0] internal_vector;
  logic [ ENTRY_SPAN-1:0] rmw_span;
  logic [ ENTRY_SPAN-1:0] rmw_read_span;

  assign issue_idx = col_issue_i.qidx[ENTRY_W-1:0];
  assign done_idx  = rd_done_qidx_i[ENTRY_W-1:0];
  assign merge_idx = merge_done_qidx_i[ENTRY_W-1:0];

  always_comb begin
    rmw_span      = '0;
    rmw_read_span = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      internal_vector[i] = entry_q[i].etype == ENTRY_CHECK_WB || entry_q[i].etype == ENTRY_SCRUB;
      rmw_span[i]        = entry_q[i].etype == ENTRY_RMW || entry_q[i].etype == ENTRY_SCRUB;
      rmw_read_span[i]   = rmw_span[i] && !entry_q[i].write;
    end
  end

  assign done_rmw       = rmw_span[done_idx];
  assign issue_rmw_read = rmw_read_span[issue_idx];

  `BHM_ASSERT(InsertOnlyWhenReady, ins_valid_i && ins_ready_o |-> !valid_q[ENTRY_W'(alloc_host)])
  `BHM_ASSERT(InsertKnown, ins_valid_i |-> !$isunknown(ins_req_i))
  `BHM_ASSERT(InternalOnlyWhenFree, int_fire |-> !valid_q[alloc_int_idx[ENTRY_W-1:0]])
  `BHM_ASSERT(InternalKnown, int_valid_i |-> !$isunknown(int_req_i))
  `BHM_ASSERT(InternalType,
              int_valid_i |-> int_req_i.etype == ENTRY_CHECK_WB || int_req_i.etype == ENTRY_SCRUB)
  `BHM_ASSERT(ScrubTakesInsertCycle, scrub_fire |-> !ins_fire)
  `BHM_ASSERT(OneScrubHeld, $onehot0(scrub_vector))
  `BHM_ASSERT(HostPoolHostOnly, (internal_vector[QUEUE_DEPTH-1:0] & valid_q[QUEUE_DEPTH-1:0]) == '0)
  `BHM_ASSERT(
      InternalPoolInternalOnly,
      (~internal_vector[NUM_ENTRIES-1:QUEUE_DEPTH] & valid_q[NUM_ENTRIES-1:QUEUE_DEPTH]) == '0)
  `BHM_ASSERT(
      IssueValidEntry,
      is_col |-> valid_q[issue_idx] && pending[issue_idx] && 32'(col_issue_i.qidx) < NUM_ENTRIES)
  `BHM_ASSERT(
      IssueNotBlocked,
      is_col && col_issue_i.first |-> (entries_o[issue_idx].ready || attach_late) && entry_q[issue_idx].phase == BURST_DATA0)
  `BHM_ASSERT(IssueDirection, is_col |-> entry_q[issue_idx].write == col_is_write)
  `BHM_ASSERT(
      WriteBackSingleBurst,
      is_col && entry_q[issue_idx].etype == ENTRY_CHECK_WB |-> col_issue_i.op == COL_WR && col_issue_i.first && col_issue_i.last && col_issue_i.check)
  `BHM_ASSERT(ReadPhaseNoAuto, is_col && issue_rmw_read |-> col_issue_i.op == COL_RD)
  `BHM_ASSERT(
      DoneForIssuedRead,
      rd_done_valid_i |-> 32'(rd_done_qidx_i) < NUM_ENTRIES && valid_q[done_idx] && !entry_q[done_idx].write && entry_q[done_idx].phase == BURST_DONE && !done_q[done_idx] && entry_q[done_idx].rmw != RMW_MERGE)
  `BHM_ASSERT(MergeOnlyForMerging, rd_done_valid_i && result_merge |-> done_rmw)
  `BHM_ASSERT(FinalNotForReadModifyWrite,
              rd_done_valid_i && result_final |-> entry_q[done_idx].etype != ENTRY_RMW)
  `BHM_ASSERT(ForwardedNeverRetried,
              rd_done_valid_i && entry_q[done_idx].fwd |-> rd_done_result_i == RD_FINAL)
  `BHM_ASSERT(
      MergeDoneForMergingEntry,
      merge_done_valid_i |-> 32'(merge_done_qidx_i) < NUM_ENTRIES && valid_q[merge_idx] && entry_q[merge_idx].rmw == RMW_MERGE && !(rd_done_valid_i && rd_done_qidx_i == merge_done_qidx_i))
  `BHM_ASSERT(OneTailPerLine, cam_fire |-> $onehot0(pred_onehot))
  `BHM_ASSERT(OneLastWritePerLine, cam_fire |-> $onehot0(last_write_onehot))
  `BHM_ASSERT(WriteCountMatches, 32'(wr_pending_q) == 32'($countones(pending & write_vector)))
  `BHM_ASSERT(ActBankNotClosing, row_act_q |-> !closing_q[row_bank_q])
  `BHM_ASSERT_KNOWN(ReadyKnown, ins_ready_o)
  `BHM_ASSERT_KNOWN(InternalReadyKnown, int_ready_o)
  `BHM_COVER(ForwardAttach, ins_attach)
  `BHM_ASSERT(AttachUndoMatches,
              attach_undo_q == (attach_cancel ? NUM_ENTRIES'(1) << attach_entry_q : '0))
  `BHM_COVER(ForwardAttachUndone, attach_cancel)
  `BHM_COVER(ForwardAttachUndoneLate, attach_late)
  `BHM_COVER(QueueFull, valid_q[QUEUE_DEPTH-1:0] == '1)
  `BHM_COVER(WriteBackWithHostLine, wb_fire && ins_fire)
  `BHM_COVER(ScrubBehindHostWrite, scrub_fire && last_write_onehot != '0)
  `BHM_COVER(ReadRetried, rd_done_valid_i && rd_done_result_i == RD_RETRY)
  `BHM_COVER(MergeDone, merge_done_valid_i)

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry_checks
    `BHM_ASSERT(ForwardCountNoWrap, fwd_count_q[i] != '1)
    `BHM_ASSERT(BankDecoded,
                valid_q[i] |-> bank_onehot_q[i] == NUM_BANKS'(1) << entry_q[i].bank[BANK_W-1:0])
  end

endmodule
