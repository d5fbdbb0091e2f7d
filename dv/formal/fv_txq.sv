`include "bhm_assert.svh"

module fv_txq
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS   = 2,
    parameter  int unsigned ROW_BITS    = 1,
    parameter  int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES,
    localparam int unsigned ENTRY_W     = $clog2(NUM_ENTRIES)
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input cfg_sched_t                               cfg_sched_i,
    input logic                                     ins_valid_i,
    input line_req_t                                ins_req_i,
    input logic                                     int_valid_i,
    input int_req_t                                 int_req_i,
    input row_cmd_t                                 row_cmd_i,
    input col_issue_t                               col_issue_i,
    input logic       [NUM_BANKS-1:0]               bank_open_i,
    input logic       [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_i,
    input logic                                     rd_done_valid_i,
    input logic       [   QIDX_W-1:0]               rd_done_qidx_i,
    input rd_result_e                               rd_done_result_i,
    input logic                                     merge_done_valid_i,
    input logic       [   QIDX_W-1:0]               merge_done_qidx_i,
    input logic                                     track_i
);

  logic                                          ins_ready_o;
  logic                                          int_ready_o;
  logic       [  NUM_BANKS-1:0]                  queued_hits_o;
  logic       [  NUM_BANKS-1:0]                  queued_any_o;
  logic       [NUM_ENTRIES-1:0]                  valid_o;
  txq_entry_t [NUM_ENTRIES-1:0]                  entries_o;
  logic       [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_o;
  logic       [NUM_ENTRIES-1:0]                  head_o;
  logic       [     QIDX_W-1:0]                  wr_pending_o;
  logic                                          ins_event_valid_o;
  logic       [ MAX_BANK_W-1:0]                  ins_event_bank_o;
  logic       [  MAX_ROW_W-1:0]                  ins_event_row_o;
  logic                                          ins_event_conflict_o;
  logic                                          ins_fire_o;
  logic       [     QIDX_W-1:0]                  ins_slot_o;
  logic                                          int_fire_o;
  logic       [     QIDX_W-1:0]                  int_slot_o;
  logic       [NUM_ENTRIES-1:0]                  issue_entry;

  logic                                          started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // the scheduler issues one entry's bursts in order, as its own checks ensure
  logic       [    ENTRY_W-1:0] col_idx;
  txq_entry_t                   col_entry;
  logic                         col_valid;
  logic                         col_write;
  logic       [    ENTRY_W-1:0] done_idx;
  logic       [    ENTRY_W-1:0] merge_idx;
  logic       [NUM_ENTRIES-1:0] owed_q;

  assign col_idx   = col_issue_i.qidx[ENTRY_W-1:0];
  assign col_entry = entries_o[col_idx];
  assign col_valid = col_issue_i.op != COL_NOP;
  assign col_write = col_issue_i.op == COL_WR || col_issue_i.op == COL_WRA;
  assign done_idx  = rd_done_qidx_i[ENTRY_W-1:0];
  assign merge_idx = merge_done_qidx_i[ENTRY_W-1:0];

  always_comb begin
    issue_entry = '0;
    if (col_valid) issue_entry[col_idx] = 1'b1;
  end

  // reads whose last burst went out and whose result has not come back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      if (col_valid && col_issue_i.last && !col_write) owed_q[col_idx] <= 1'b1;
      if (rd_done_valid_i) owed_q[done_idx] <= 1'b0;
    end
  end

  logic [11:0] cap_q;

  always_ff @(posedge clk_i) cap_q <= cfg_sched_i.age_cap;

  // A reset in the first cycle only, a fixed age cap, and lines narrowed to two slots and
  // four write-buffer slots. The queue's own input rules hold.
  always_comb begin
    assume (rst_ni == started_q);
    assume (!started_q || cfg_sched_i.age_cap == cap_q);
    assume (cfg_sched_i.age_cap < 12'd8);

    assume (ins_req_i.bank < MAX_BANK_W'(NUM_BANKS));
    assume (ins_req_i.row < MAX_ROW_W'(1 << ROW_BITS));
    assume (ins_req_i.slot < SLOT_W'(2));
    assume (ins_req_i.wdb_idx < WDB_IDX_W'(4));
    assume (ins_req_i.rob_idx == '0);
    assume (ins_req_i.word_full == '0 || ins_req_i.word_full == '1 ||
            ins_req_i.word_full == WORDS_PER_LINE'(1));
    assume (ins_req_i.word_part == '0 || ins_req_i.word_part == WORDS_PER_LINE'(2));
    assume ((ins_req_i.word_full & ins_req_i.word_part) == '0);

    assume (int_req_i.etype == ENTRY_CHECK_WB || int_req_i.etype == ENTRY_SCRUB);
    assume (int_req_i.bank < MAX_BANK_W'(NUM_BANKS));
    assume (int_req_i.row < MAX_ROW_W'(1 << ROW_BITS));
    assume (int_req_i.slot < SLOT_W'(2) || int_req_i.etype == ENTRY_CHECK_WB);
    assume (int_req_i.wdb_idx < WDB_IDX_W'(4));

    assume (row_cmd_i.op inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_PREA, ROW_REF});
    assume (row_cmd_i.bank < MAX_BANK_W'(NUM_BANKS));

    // column commands
    if (col_valid) begin
      assume (32'(col_issue_i.qidx) < NUM_ENTRIES);
      assume (valid_o[col_idx] && col_entry.phase != BURST_DONE);
      assume (col_issue_i.first == (col_entry.phase == BURST_DATA0));
      assume (!col_issue_i.first || col_entry.ready);
      assume (col_write == col_entry.write);
      if (col_entry.etype == ENTRY_CHECK_WB) begin
        assume (col_issue_i.op == COL_WR && col_issue_i.last);
      end else begin
        assume (!(col_issue_i.first && col_issue_i.last));
      end
      if (!col_entry.write) begin
        if (col_entry.fwd) begin
          assume (col_issue_i.op == COL_FWD);
        end else if (col_entry.etype == ENTRY_READ) begin
          assume (col_issue_i.op inside {COL_RD, COL_RDA});
        end else begin
          assume (col_issue_i.op == COL_RD);
        end
      end
    end

    // read results and merges
    if (rd_done_valid_i) begin
      assume (32'(rd_done_qidx_i) < NUM_ENTRIES);
      assume (owed_q[done_idx] && valid_o[done_idx]);
      if (entries_o[done_idx].fwd) assume (rd_done_result_i == RD_FINAL);
      if (entries_o[done_idx].etype == ENTRY_READ) assume (rd_done_result_i != RD_MERGE);
      if (entries_o[done_idx].etype == ENTRY_RMW) assume (rd_done_result_i != RD_FINAL);
      assume (rd_done_result_i inside {RD_FINAL, RD_RETRY, RD_MERGE});
    end
    if (merge_done_valid_i) begin
      assume (32'(merge_done_qidx_i) < NUM_ENTRIES);
      assume (valid_o[merge_idx] && entries_o[merge_idx].rmw == RMW_MERGE);
      assume (!(rd_done_valid_i && rd_done_qidx_i == merge_done_qidx_i));
    end
  end

  bhm_txq #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_txq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_sched_i         (cfg_sched_i),
      .ins_valid_i         (ins_valid_i),
      .ins_req_i           (ins_req_i),
      .ins_ready_o         (ins_ready_o),
      .int_valid_i         (int_valid_i),
      .int_req_i           (int_req_i),
      .int_ready_o         (int_ready_o),
      .row_cmd_i           (row_cmd_i),
      .col_issue_i         (col_issue_i),
      .auto_col_i          (col_issue_i),
      .issue_entry_i       (issue_entry),
      .bank_open_i         (bank_open_i),
      .open_row_i          (open_row_i),
      .rd_done_valid_i     (rd_done_valid_i),
      .rd_done_qidx_i      (rd_done_qidx_i),
      .rd_done_result_i    (rd_done_result_i),
      .merge_done_valid_i  (merge_done_valid_i),
      .merge_done_qidx_i   (merge_done_qidx_i),
      .queued_hits_o       (queued_hits_o),
      .queued_any_o        (queued_any_o),
      .valid_o             (valid_o),
      .entries_o           (entries_o),
      .older_o             (older_o),
      .head_o              (head_o),
      .wr_pending_o        (wr_pending_o),
      .ins_event_valid_o   (ins_event_valid_o),
      .ins_event_bank_o    (ins_event_bank_o),
      .ins_event_row_o     (ins_event_row_o),
      .ins_event_conflict_o(ins_event_conflict_o),
      .ins_fire_o          (ins_fire_o),
      .ins_slot_o          (ins_slot_o),
      .int_fire_o          (int_fire_o),
      .int_slot_o          (int_slot_o)
  );

  bhm_txq_check #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_sched_i     (cfg_sched_i),
      .ins_req_i       (ins_req_i),
      .int_req_i       (int_req_i),
      .col_issue_i     (col_issue_i),
      .issue_entry_i   (issue_entry),
      .rd_done_valid_i (rd_done_valid_i),
      .rd_done_qidx_i  (rd_done_qidx_i),
      .rd_done_result_i(rd_done_result_i),
      .valid_o         (valid_o),
      .entries_o       (entries_o),
      .older_o         (older_o),
      .ins_fire_o      (ins_fire_o),
      .ins_slot_o      (ins_slot_o),
      .int_fire_o      (int_fire_o),
      .int_slot_o      (int_slot_o),
      .track_i         (track_i)
  );

  // a forwarded read that completes and leaves, a merge, a retry, a full host pool and a
  // starving entry are reachable
  logic                   forward_seen_q;
  logic [NUM_ENTRIES-1:0] forward_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_seen_q <= 1'b0;
      forward_held_q <= '0;
    end else begin
      if (col_valid && col_issue_i.op == COL_FWD && col_issue_i.last) forward_seen_q <= 1'b1;
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        forward_held_q[i] <= valid_o[i] && entries_o[i].fwd;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (forward_seen_q && rd_done_valid_i);
      cover ((forward_held_q & ~valid_o) != '0);
      cover (merge_done_valid_i);
      cover (rd_done_valid_i && rd_done_result_i == RD_RETRY);
      cover (valid_o[QUEUE_DEPTH-1:0] == '1 && int_fire_o);
      cover (valid_o[0] && entries_o[0].starving && entries_o[0].phase == BURST_DATA0);
    end
  end

  logic unused;
  assign unused = ^{ins_ready_o, int_ready_o, queued_hits_o, queued_any_o, head_o, wr_pending_o,
                    ins_event_valid_o, ins_event_bank_o, ins_event_row_o, ins_event_conflict_o};

endmodule
