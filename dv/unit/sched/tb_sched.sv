`timescale 1ns / 1ps

module tb_sched;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;
  parameter int unsigned QUEUE_DEPTH = 64;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES;
  localparam int NUM_TAGS = 128;
  localparam int NUM_WDB = 64;
  localparam int NONE = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // stimulus
  cfg_timing_t                                  cfg_timing;
  cfg_sched_t                                   cfg_sched;
  logic                                         enable;
  logic                                         init_valid;
  row_cmd_t                                     init_cmd;
  logic                                         init_ready;
  logic                                         ins_valid;
  line_req_t                                    ins_req;
  logic                                         ins_ready;
  logic                                         ref_valid;
  row_cmd_t                                     ref_cmd;
  logic                                         ref_urgent;
  logic                                         ref_gnt;
  logic        [  NUM_BANKS-1:0]                ref_hold;
  logic                                         rd_credit_ok;
  logic                                         fwd_credit_ok;
  logic                                         rd_done_valid;
  logic        [     QIDX_W-1:0]                rd_done_qidx;
  rd_result_e                                   rd_done_result;
  logic                                         merge_done_valid;
  logic        [     QIDX_W-1:0]                merge_done_qidx;
  logic                                         int_valid;
  int_req_t                                     int_req;
  logic                                         int_ready;

  // check-burst cache lookup, from the model below
  logic        [NUM_ENTRIES-1:0]                chk_hit;
  logic        [NUM_ENTRIES-1:0]                chk_fill;
  logic        [NUM_ENTRIES-1:0]                chk_block;
  logic        [NUM_ENTRIES-1:0][CBC_IDX_W-1:0] chk_idx;
  logic                                         cbc_stall;

  // weak rows
  logic                                         push_valid;
  weak_row_t                                    push_row;
  logic                                         push_ready;
  logic        [ RET_TIME_W-1:0]                wk_window;
  logic        [ RET_TIME_W-1:0]                wk_urgent_slack;
  row_cmd_t                                     ack_cmd;
  logic                                         wk_valid;
  row_cmd_t                                     wk_cmd;
  logic                                         wk_urgent;
  logic                                         wk_high;
  logic                                         wk_gnt;
  logic                                         dlq_missed;
  dlq_status_t                                  dlq_status;

  // design outputs
  row_cmd_t                                     row_cmd;
  col_issue_t                                   col_issue;
  col_cmd_t                                     col_cmd;

  assign col_cmd = '{op: col_issue.op, bank: col_issue.bank, col: col_issue.col, par: 1'b0};

  logic       [  NUM_BANKS-1:0]                  bank_open;
  logic       [  NUM_BANKS-1:0][   ROW_BITS-1:0] open_row;
  logic       [  NUM_BANKS-1:0]                  act_ok;
  logic       [  NUM_BANKS-1:0]                  act_bank_ok;
  logic       [  NUM_BANKS-1:0]                  pre_ok;
  logic       [  NUM_BANKS-1:0]                  rd_ok;
  logic       [  NUM_BANKS-1:0]                  wr_ok;
  logic       [  NUM_BANKS-1:0]                  refpb_ok;
  logic                                          prea_ok;
  logic                                          ref_ok;
  logic                                          mrs_ok;
  logic                                          pde_ok;
  logic                                          pdx_ok;
  logic                                          sre_ok;
  logic                                          srx_ok;
  logic                                          ref_busy;
  logic       [  NUM_BANKS-1:0]                  refpb_busy;
  logic                                          busy_ext_valid;
  logic       [           15:0]                  busy_ext_cycles;
  logic                                          busy_timeout;
  logic       [  NUM_BANKS-1:0]                  queued_hits;
  logic       [  NUM_BANKS-1:0]                  queued_any;
  logic       [NUM_ENTRIES-1:0]                  txq_valid;
  txq_entry_t [NUM_ENTRIES-1:0]                  txq_entries;
  logic       [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] txq_older;
  logic       [NUM_ENTRIES-1:0]                  txq_head;
  logic       [     QIDX_W-1:0]                  txq_wr_pending;
  logic                                          txq_ins_valid;
  logic       [ MAX_BANK_W-1:0]                  txq_ins_bank;
  logic       [  MAX_ROW_W-1:0]                  txq_ins_row;
  logic                                          txq_ins_conflict;
  logic       [NUM_ENTRIES-1:0]                  txq_issue;

  bhm_txq #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_txq (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_sched_i         (cfg_sched),
      .ins_valid_i         (ins_valid),
      .ins_req_i           (ins_req),
      .ins_ready_o         (ins_ready),
      .int_valid_i         (int_valid),
      .int_req_i           (int_req),
      .int_ready_o         (int_ready),
      .row_cmd_i           (row_cmd),
      .col_issue_i         (col_issue),
      .auto_col_i          (col_issue),
      .issue_entry_i       (txq_issue),
      .bank_open_i         (bank_open),
      .open_row_i          (open_row),
      .rd_done_valid_i     (rd_done_valid),
      .rd_done_qidx_i      (rd_done_qidx),
      .rd_done_result_i    (rd_done_result),
      .merge_done_valid_i  (merge_done_valid),
      .merge_done_qidx_i   (merge_done_qidx),
      .queued_hits_o       (queued_hits),
      .queued_any_o        (queued_any),
      .valid_o             (txq_valid),
      .entries_o           (txq_entries),
      .older_o             (txq_older),
      .head_o              (txq_head),
      .wr_pending_o        (txq_wr_pending),
      .ins_event_valid_o   (txq_ins_valid),
      .ins_event_bank_o    (txq_ins_bank),
      .ins_event_row_o     (txq_ins_row),
      .ins_event_conflict_o(txq_ins_conflict)
  );

  // commands in flight, decoded by the scheduler for the tracker
  logic [NUM_BANKS-1:0] row_flight_bank;
  logic                 row_flight_act;
  logic                 row_flight_pc;
  logic                 row_flight_prea;
  logic [NUM_BANKS-1:0] col_flight_bank;
  logic                 col_flight_rd;
  logic                 col_flight_wr;
  logic                 col_flight_auto;

  bhm_sched #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sched (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .enable_i            (enable),
      .hold_i              (1'b0),
      .host_block_i        (1'b0),
      .cfg_sched_i         (cfg_sched),
      .valid_i             (txq_valid),
      .entries_i           (txq_entries),
      .older_i             (txq_older),
      .head_i              (txq_head),
      .wr_pending_i        (txq_wr_pending),
      .ins_event_valid_i   (txq_ins_valid),
      .ins_event_bank_i    (txq_ins_bank),
      .ins_event_row_i     (txq_ins_row),
      .ins_event_conflict_i(txq_ins_conflict),
      .chk_hit_i           (chk_hit),
      .chk_fill_i          (chk_fill),
      .chk_block_i         (chk_block),
      .chk_idx_i           (chk_idx),
      .cbc_stall_i         (cbc_stall),
      .open_row_i          (open_row),
      .bank_open_i         (bank_open),
      .act_ok_i            (act_ok),
      .pre_ok_i            (pre_ok),
      .rd_ok_i             (rd_ok),
      .wr_ok_i             (wr_ok),
      .prea_ok_i           (prea_ok),
      .ref_ok_i            (ref_ok),
      .mrs_ok_i            (mrs_ok),
      .refpb_ok_i          (refpb_ok),
      .pde_ok_i            (pde_ok),
      .pdx_ok_i            (pdx_ok),
      .sre_ok_i            (sre_ok),
      .srx_ok_i            (srx_ok),
      .init_cmd_valid_i    (init_valid),
      .init_cmd_i          (init_cmd),
      .init_cmd_ready_o    (init_ready),
      .replay_active_i     (1'b0),
      .replay_row_cmd_i    ('0),
      .replay_col_issue_i  ('0),
      .ref_req_valid_i     (ref_valid),
      .ref_req_cmd_i       (ref_cmd),
      .ref_req_urgent_i    (ref_urgent),
      .ref_req_gnt_o       (ref_gnt),
      .ref_hold_i          (ref_hold),
      .wk_req_valid_i      (wk_valid),
      .wk_req_cmd_i        (wk_cmd),
      .wk_req_urgent_i     (wk_urgent),
      .wk_req_high_i       (wk_high),
      .wk_req_gnt_o        (wk_gnt),
      .rd_credit_ok_i      (rd_credit_ok),
      .fwd_credit_ok_i     (fwd_credit_ok),
      .row_cmd_o           (row_cmd),
      .col_issue_o         (col_issue),
      .row_flight_bank_o   (row_flight_bank),
      .row_flight_act_o    (row_flight_act),
      .row_flight_pc_o     (row_flight_pc),
      .row_flight_prea_o   (row_flight_prea),
      .col_flight_bank_o   (col_flight_bank),
      .col_flight_rd_o     (col_flight_rd),
      .col_flight_wr_o     (col_flight_wr),
      .col_flight_auto_o   (col_flight_auto),
      .own_row_cmd_o       (),
      .own_col_issue_o     (),
      .issue_entry_o       (txq_issue),
      .cont_pending_o      ()
  );

  bhm_timing #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_timing (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg_timing),
      .busy_limit_i     (16'd400),
      .dev_busy_i       (1'b0),
      .row_cmd_i        (row_cmd),
      .col_cmd_i        (col_cmd),
      .row_flight_bank_i(row_flight_bank),
      .row_flight_act_i (row_flight_act),
      .row_flight_pc_i  (row_flight_pc),
      .row_flight_prea_i(row_flight_prea),
      .col_flight_bank_i(col_flight_bank),
      .col_flight_rd_i  (col_flight_rd),
      .col_flight_wr_i  (col_flight_wr),
      .col_flight_auto_i(col_flight_auto),
      .bank_open_o      (bank_open),
      .open_row_o       (open_row),
      .act_ok_o         (act_ok),
      .act_bank_ok_o    (act_bank_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .refpb_ok_o       (refpb_ok),
      .bank_idle_o      (),
      .prea_ok_o        (prea_ok),
      .ref_ok_o         (ref_ok),
      .mrs_ok_o         (mrs_ok),
      .pde_ok_o         (pde_ok),
      .pdx_ok_o         (pdx_ok),
      .sre_ok_o         (sre_ok),
      .srx_ok_o         (srx_ok),
      .ref_busy_o       (ref_busy),
      .refpb_busy_o     (refpb_busy),
      .busy_ext_valid_o (busy_ext_valid),
      .busy_ext_cycles_o(busy_ext_cycles),
      .busy_timeout_o   (busy_timeout)
  );

  logic [NUM_BANKS-1:0] dlq_bank_busy;

  assign dlq_bank_busy = refpb_busy | ref_hold;

  bhm_dlq #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_dlq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .window_i     (wk_window),
      .urgent_i     (wk_urgent_slack),
      .soon_i       (wk_urgent_slack),
      .push_valid_i (push_valid),
      .push_row_i   (push_row),
      .push_ready_o (push_ready),
      .bank_open_i  (bank_open),
      .open_row_i   (open_row),
      .bank_busy_i  (dlq_bank_busy),
      .bank_ready_i (act_bank_ok),
      .ack_row_cmd_i(ack_cmd),
      .req_valid_o  (wk_valid),
      .req_cmd_o    (wk_cmd),
      .req_urgent_o (wk_urgent),
      .req_high_o   (wk_high),
      .req_gnt_i    (wk_gnt),
      .empty_o      (),
      .soon_o       (),
      .missed_o     (dlq_missed),
      .status_o     (dlq_status)
  );

  sched_timing_checker #(
      .NUM_BANKS(NUM_BANKS)
  ) u_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cfg_i    (cfg_timing),
      .row_cmd_i(row_cmd),
      .col_cmd_i(col_cmd)
  );

  // request bookkeeping, in insertion order

  typedef struct {
    entry_type_e kind;
    bit write;
    bit full;
    int bank;
    int row;
    int slot;
    int tag;
    int wdb;
    int writer;
    int t_ins;
    int t_first;
    int t_last;
    int t_merge;
    int t_active;
    int qidx;
    int cidx;
    bit half_done[2];
    bit write_phase;
    bit merging;
    bit retried;
    bit pass_fill;
    bit fwd;
    bit done;
  } req_t;

  req_t reqs[int];
  int next_id;
  int tag_owner[NUM_TAGS];
  int wdb_owner[NUM_WDB];
  int int_owner[NUM_ENTRIES];
  int last_writer[int];
  int dev_data[int];
  int line_reqs[int][$];
  int cycle;
  int errors;
  int fwd_count;
  int fill_count;
  int wb_count;
  int retry_count;
  int merge_count;
  int scrub_final_count;
  int wb_with_host;
  int blocked_cycles;
  int forced_wb;
  int scrubs_held;
  int group_writes[int];
  int merging_entry[int];

  // request wanted at the insert port; kind READ, WRITE (full or whole words) or RMW
  typedef struct {
    entry_type_e kind;
    bit full;
    int bank;
    int row;
    int slot;
  } want_t;

  want_t ins_fifo[$];
  want_t wb_fifo[$];
  want_t scrub_fifo[$];

  function automatic int line_key(int bank, int row, int slot);
    return (bank << 21) | (row << 5) | slot;
  endfunction

  function automatic int group_key(int bank, int row, int slot);
    return (bank << 21) | (row << 5) | (slot & 28);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("tb: %s at cycle %0d", msg, cycle);
    if (errors >= 50) $fatal(1, "tb: stopping after %0d errors", errors);
  endfunction

  function automatic int free_tag();
    for (int t = 0; t < NUM_TAGS; t++) if (tag_owner[t] == NONE) return t;
    return NONE;
  endfunction

  function automatic int free_wdb();
    for (int w = 0; w < NUM_WDB; w++) if (wdb_owner[w] == NONE) return w;
    return NONE;
  endfunction

  function automatic bit complete(int id);
    return reqs[id].done;
  endfunction

  function automatic bit is_write_kind(entry_type_e kind);
    return kind == ENTRY_WRITE || kind == ENTRY_RMW || kind == ENTRY_SCRUB;
  endfunction

  function automatic void finish(int id);
    reqs[id].done = 1;
    if (reqs[id].kind == ENTRY_SCRUB) scrubs_held--;
    if (is_write_kind(reqs[id].kind))
      group_writes[group_key(reqs[id].bank, reqs[id].row, reqs[id].slot)]--;
  endfunction

  function automatic void count_write(req_t r);
    int g;
    g = group_key(r.bank, r.row, r.slot);
    if (!is_write_kind(r.kind)) return;
    if (!group_writes.exists(g)) group_writes[g] = 0;
    group_writes[g]++;
  endfunction

  // every line request of the run has finished
  function automatic int outstanding();
    int n;
    n = 0;
    foreach (reqs[id]) if (!complete(id)) n++;
    return n;
  endfunction

  function automatic req_t new_req(entry_type_e kind, int bank, int row, int slot);
    req_t r;
    r.kind = kind;
    r.write = kind != ENTRY_READ;
    r.full = 0;
    r.bank = bank;
    r.row = row;
    r.slot = slot;
    r.tag = NONE;
    r.wdb = NONE;
    r.writer = NONE;
    r.t_ins = cycle;
    r.t_first = NONE;
    r.t_last = NONE;
    r.t_merge = NONE;
    r.t_active = cycle;
    r.qidx = NONE;
    r.cidx = NONE;
    r.half_done[0] = 0;
    r.half_done[1] = 0;
    r.write_phase = kind == ENTRY_WRITE;
    r.merging = 0;
    r.retried = 0;
    r.pass_fill = 0;
    r.fwd = 0;
    r.done = 0;
    return r;
  endfunction

  // insert driver

  always @(posedge clk) begin
    if (!rst_n) begin
      ins_valid <= 1'b0;
    end else begin
      bit fired;
      fired = ins_valid && ins_ready;
      if (fired) begin
        req_t r;
        int key;
        entry_type_e kind;
        if (!ins_req.write) kind = ENTRY_READ;
        else if (ins_req.word_part == '0) kind = ENTRY_WRITE;
        else kind = ENTRY_RMW;
        r = new_req(kind, int'(ins_req.bank), int'(ins_req.row), int'(ins_req.slot));
        r.full = ins_req.write && (&ins_req.word_full) && ins_req.word_part == '0;
        r.tag = int'(ins_req.rob_idx);
        r.wdb = ins_req.write ? int'(ins_req.wdb_idx) : NONE;
        key = line_key(r.bank, r.row, r.slot);
        r.writer = last_writer.exists(key) ? last_writer[key] : NONE;
        reqs[next_id] = r;
        tag_owner[r.tag] = next_id;
        if (r.write) begin
          wdb_owner[r.wdb] = next_id;
          last_writer[key] = next_id;
        end
        line_reqs[key].push_back(next_id);
        count_write(r);
        next_id++;
        void'(ins_fifo.pop_front());
      end

      // hold a line until it is taken, then present the next one
      if (!ins_valid || fired) begin
        ins_valid <= 1'b0;
        if (ins_fifo.size() > 0) begin
          want_t w;
          int tag;
          int wdb;
          bit write;
          w     = ins_fifo[0];
          write = w.kind != ENTRY_READ;
          tag   = free_tag();
          wdb   = free_wdb();
          if (tag != NONE && (!write || wdb != NONE)) begin
            ins_valid <= 1'b1;
            ins_req.write <= write;
            if (w.kind == ENTRY_RMW) begin
              ins_req.word_full <= 8'h0f;
              ins_req.word_part <= 8'h10;
            end else begin
              ins_req.word_full <= w.full ? '1 : 8'h3c;
              ins_req.word_part <= '0;
            end
            ins_req.bank <= MAX_BANK_W'(w.bank);
            ins_req.row <= MAX_ROW_W'(w.row);
            ins_req.slot <= SLOT_W'(w.slot);
            ins_req.rob_idx <= ROB_IDX_W'(tag);
            ins_req.wdb_idx <= write ? WDB_IDX_W'(wdb) : WDB_IDX_W'($urandom_range(0, 63));
            tag_owner[tag] = -2;
            if (write) wdb_owner[wdb] = -2;
          end
        end
      end
    end
  end

  // internal insert driver: write-backs of the cache model first, then scrub lines

  int scrub_wdb;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_valid <= 1'b0;
      int_req   <= '0;
      scrub_wdb = NONE;
    end else begin
      bit fired;
      fired = int_valid && int_ready;
      if (fired) begin
        req_t r;
        int   key;
        int   q;
        q = int'(u_txq.alloc_int_idx);
        r = new_req(int_req.etype, int'(int_req.bank), int'(int_req.row), int'(int_req.slot));
        r.qidx = q;
        if (int_owner[q] != NONE) fail($sformatf("internal entry %0d given twice", q));
        if (q < int'(QUEUE_DEPTH)) fail("internal line placed in the host pool");
        int_owner[q] = next_id;
        if (int_req.etype == ENTRY_SCRUB) begin
          key = line_key(r.bank, r.row, r.slot);
          r.wdb = int'(int_req.wdb_idx);
          scrub_wdb = NONE;
          r.writer = last_writer.exists(key) ? last_writer[key] : NONE;
          wdb_owner[r.wdb] = next_id;
          line_reqs[key].push_back(next_id);
          count_write(r);
          void'(scrub_fifo.pop_front());
          if (ins_valid && ins_ready) fail("host line inserted in the cycle of a scrub line");
          if ($countones(txq_valid[NUM_ENTRIES-1:QUEUE_DEPTH]) > INT_ENTRIES - 2)
            fail("scrub line taken with fewer than two free internal entries");
          scrubs_held++;
          if (scrubs_held > 1) fail("two scrub lines held");
        end else begin
          void'(wb_fifo.pop_front());
          if (ins_valid && ins_ready) wb_with_host++;
        end
        reqs[next_id] = r;
        next_id++;
      end

      // like the pseudo channel's arbiter, a waiting write-back goes ahead of a scrub line
      int_valid <= 1'b0;
      if (wb_fifo.size() > 0) begin
        int_valid <= 1'b1;
        int_req <= '{
            etype: ENTRY_CHECK_WB,
            bank: MAX_BANK_W'(wb_fifo[0].bank),
            row: MAX_ROW_W'(wb_fifo[0].row),
            slot: SLOT_W'(wb_fifo[0].slot),
            wdb_idx: '0
        };
      end else if (scrub_fifo.size() > 0) begin
        if (scrub_wdb == NONE) begin
          scrub_wdb = free_wdb();
          if (scrub_wdb != NONE) wdb_owner[scrub_wdb] = -2;
        end
        if (scrub_wdb != NONE) begin
          int_valid <= 1'b1;
          int_req <= '{
              etype: ENTRY_SCRUB,
              bank: MAX_BANK_W'(scrub_fifo[0].bank),
              row: MAX_ROW_W'(scrub_fifo[0].row),
              slot: SLOT_W'(scrub_fifo[0].slot),
              wdb_idx: WDB_IDX_W'(scrub_wdb)
          };
        end
      end
    end
  end

  // check-burst cache model: tags per check group, a valid bit per line, pins,
  // dirty lines and queued write-backs; the lookup is registered like the cache's

  localparam int CBC_MAX = CBC_ENTRIES;

  typedef struct {
    bit valid;
    int key;
    bit line_valid[4];
    int pin;
    bit dirty;
    bit wb_queued;
  } cbc_t;

  cbc_t cbc[CBC_MAX];
  int cbc_cap;
  bit wb_enable;
  bit stall_only;

  function automatic int cbc_match(int key);
    for (int k = 0; k < cbc_cap; k++) if (cbc[k].valid && cbc[k].key == key) return k;
    return NONE;
  endfunction

  function automatic bit cbc_free(int k);
    return !cbc[k].valid || (cbc[k].pin == 0 && !cbc[k].dirty && !cbc[k].wb_queued);
  endfunction

  function automatic int cbc_victim();
    for (int k = 0; k < cbc_cap; k++) if (!cbc[k].valid) return k;
    for (int k = 0; k < cbc_cap; k++) if (cbc_free(k)) return k;
    return NONE;
  endfunction

  function automatic bit cbc_busy();
    for (int k = 0; k < cbc_cap; k++)
    if (cbc[k].valid && (cbc[k].dirty || cbc[k].wb_queued)) return 1;
    return 0;
  endfunction

  // a write of the group is waiting in the queue
  function automatic bit group_write_waiting(int key);
    return group_writes.exists(key) && group_writes[key] > 0;
  endfunction

  // The commands come from the scheduler's register, a cycle after their choice, so the
  // checks compare them with the lookup of that cycle. Like the cache, the lookup counts the
  // pick in the register as applied, whichever of the two blocks sees it first.
  logic [NUM_ENTRIES-1:0]                chk_hit_q;
  logic [NUM_ENTRIES-1:0]                chk_fill_q;
  logic [NUM_ENTRIES-1:0]                chk_block_q;
  logic [NUM_ENTRIES-1:0][CBC_IDX_W-1:0] chk_idx_q;
  int                                    pick_applied_cycle = -1;

  always @(posedge clk) begin
    chk_hit_q   <= chk_hit;
    chk_fill_q  <= chk_fill;
    chk_block_q <= chk_block;
    chk_idx_q   <= chk_idx;
  end

  function automatic void apply_pick();
    int id;
    if (pick_applied_cycle == cycle) return;
    if (col_issue.op == COL_NOP || col_issue.op == COL_FWD || !col_issue.first) return;
    id = find_issuer(col_issue);
    if (id == NONE) return;
    pick_applied_cycle = cycle;
    cbc_pick(col_issue, id);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_hit   <= '0;
      chk_fill  <= '0;
      chk_block <= '0;
      chk_idx   <= '0;
      cbc_stall <= 1'b0;
    end else begin
      bit stall;
      stall = 0;
      apply_pick();
      for (int i = 0; i < int'(NUM_ENTRIES); i++) begin
        txq_entry_t e;
        int m;
        int key;
        e   = txq_entries[i];
        key = group_key(int'(e.bank), int'(e.row), int'(e.slot));
        m   = cbc_match(key);
        chk_hit[i]   <= 1'b0;
        chk_fill[i]  <= 1'b0;
        chk_block[i] <= 1'b0;
        chk_idx[i]   <= '0;
        if (txq_valid[i]) begin
          if (m != NONE) begin
            chk_hit[i]  <= 1'b1;
            chk_idx[i]  <= CBC_IDX_W'(m);
            chk_fill[i] <= !e.write && !e.fwd && !cbc[m].line_valid[e.slot%4];
          end else if (e.etype != ENTRY_CHECK_WB) begin
            int v;
            v = cbc_victim();
            chk_idx[i]  <= CBC_IDX_W'(v == NONE ? 0 : v);
            chk_fill[i] <= !e.write && !e.fwd;
            if (v == NONE && !e.fwd) begin
              chk_block[i] <= 1'b1;
              if (e.phase != BURST_DONE) stall = 1;
            end
          end
        end
      end
      cbc_stall <= stall;
      if (stall) blocked_cycles++;

      // one write-back request at a time, once no write of its group waits or on a stall
      if (wb_enable && wb_fifo.size() == 0) begin
        for (int k = 0; k < cbc_cap; k++) begin
          if (cbc[k].valid && cbc[k].dirty && !cbc[k].wb_queued &&
              (cbc_stall || (!stall_only && !group_write_waiting(
                  cbc[k].key
              )))) begin
            want_t w;
            w.kind = ENTRY_CHECK_WB;
            w.full = 0;
            w.bank = cbc[k].key >> 21;
            w.row  = (cbc[k].key >> 5) & 16'hffff;
            w.slot = cbc[k].key & 31;
            wb_fifo.push_back(w);
            cbc[k].wb_queued = 1;
            break;
          end
        end
      end
    end
  end

  // the scheduler's choice at the first burst of an entry
  function automatic void cbc_pick(col_issue_t c, int id);
    int k;
    int key;
    k   = int'(c.cidx);
    key = group_key(reqs[id].bank, reqs[id].row, reqs[id].slot);
    if (k >= cbc_cap) begin
      fail($sformatf("cache index %0d out of range", k));
      return;
    end
    if (c.alloc) begin
      if (!cbc_free(k)) fail($sformatf("request %0d allocates busy cache entry %0d", id, k));
      cbc[k].valid = 1;
      cbc[k].key   = key;
      foreach (cbc[k].line_valid[l]) cbc[k].line_valid[l] = 0;
      cbc[k].pin = 0;
      cbc[k].dirty = 0;
      cbc[k].wb_queued = 0;
    end else if (!cbc[k].valid || cbc[k].key != key) begin
      fail($sformatf("request %0d hits cache entry %0d of another group", id, k));
    end
    if (c.check && c.op == COL_WR) begin
      cbc[k].dirty = 0;
      cbc[k].wb_queued = 0;
      return;
    end
    if (c.check) foreach (cbc[k].line_valid[l]) cbc[k].line_valid[l] = 1;
    cbc[k].pin++;
    reqs[id].cidx = k;
  endfunction

  function automatic void cbc_unpin(int id);
    int k;
    k = reqs[id].cidx;
    if (k == NONE) return;
    if (cbc[k].pin == 0) fail($sformatf("cache entry %0d unpinned below zero", k));
    else cbc[k].pin--;
  endfunction

  // read return, merges and credits

  typedef struct {
    int id;
    int due;
    int bursts;
    bit fwd;
  } ret_t;

  typedef struct {
    int id;
    int due;
  } merge_t;

  ret_t ret_fifo[$];
  merge_t merge_fifo[$];
  int rd_outstanding;
  int fwd_outstanding;
  int rd_credit_limit;
  int credit_stall_pct;
  int ret_extra_max;
  int retry_pct;
  int scrub_fix_pct;
  bit credit_stall;
  int last_due;
  int done_id;

  // like the read return, a forward credit needs a read credit to spare
  assign rd_credit_ok = rd_outstanding < rd_credit_limit && !credit_stall;
  assign fwd_credit_ok = fwd_outstanding + 2 <= FWD_CREDITS && rd_outstanding + 1 < rd_credit_limit &&
      !credit_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_done_valid  <= 1'b0;
      rd_done_result <= RD_FINAL;
      credit_stall   <= 1'b0;
    end else begin
      rd_done_valid <= 1'b0;
      if (ret_fifo.size() > 0 && ret_fifo[0].due <= cycle) begin
        ret_t r;
        rd_result_e result;
        r = ret_fifo.pop_front();
        if (r.fwd) result = RD_FINAL;
        else if (!reqs[r.id].retried && $urandom_range(0, 99) < retry_pct) result = RD_RETRY;
        else if (reqs[r.id].kind == ENTRY_RMW) result = RD_MERGE;
        else if (reqs[r.id].kind == ENTRY_SCRUB && $urandom_range(0, 99) < scrub_fix_pct)
          result = RD_MERGE;
        else result = RD_FINAL;
        rd_done_valid  <= 1'b1;
        rd_done_qidx   <= QIDX_W'(reqs[r.id].qidx);
        rd_done_result <= result;
        done_id        <= r.id;
        if (r.fwd) fwd_outstanding -= r.bursts;
        else rd_outstanding -= r.bursts;
      end
      credit_stall <= credit_stall_pct > 0 && $urandom_range(0, 99) < credit_stall_pct;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_done_valid <= 1'b0;
      merge_done_qidx  <= '0;
    end else begin
      merge_done_valid <= 1'b0;
      if (merge_fifo.size() > 0 && merge_fifo[0].due <= cycle) begin
        merge_t m;
        m = merge_fifo.pop_front();
        merge_done_valid <= 1'b1;
        merge_done_qidx  <= QIDX_W'(reqs[m.id].qidx);
      end
    end
  end

  // command monitor: order, data source, each burst once

  int open_bank_row[NUM_BANKS];
  int seq_id;
  int seq_left;
  int wr_expected;
  int col_log_t[$];
  bit col_log_write[$];
  col_op_e col_log_op[$];
  int col_log_id[$];
  bit col_log_check[$];
  int row_log_t[$];
  row_cmd_t row_log_cmd[$];
  int row_log_hits[$];

  function automatic int queued_row_hits(int bank, int row);
    int n;
    n = 0;
    foreach (reqs[id]) begin
      if (!reqs[id].half_done[0] && !reqs[id].done && reqs[id].bank == bank && reqs[id].row == row)
        n++;
    end
    return n;
  endfunction

  function automatic int find_issuer(col_issue_t c);
    if (c.etype == ENTRY_CHECK_WB || c.etype == ENTRY_SCRUB) begin
      if (int'(c.qidx) >= int'(NUM_ENTRIES) || int_owner[c.qidx] == NONE) return NONE;
      return int_owner[c.qidx];
    end
    if (tag_owner[c.rob_idx] < 0) return NONE;
    return tag_owner[c.rob_idx];
  endfunction

  function automatic void log_column(col_issue_t c, int id, bit is_write);
    col_log_t.push_back(cycle);
    col_log_write.push_back(is_write);
    col_log_op.push_back(c.op);
    col_log_id.push_back(id);
    col_log_check.push_back(c.check);
  endfunction

  function automatic void check_column(col_issue_t c);
    int id;
    int key;
    int h;
    int q;
    bit is_write;
    bit is_fwd;
    bit want_write;
    if (c.op == COL_NOP) return;
    is_write = c.op == COL_WR || c.op == COL_WRA;
    is_fwd = c.op == COL_FWD;
    h = int'(c.half);
    q = int'(c.qidx);
    id = find_issuer(c);
    if (id == NONE) begin
      fail($sformatf("column command for unknown tag %0d or entry %0d", c.rob_idx, c.qidx));
      return;
    end
    key = line_key(reqs[id].bank, reqs[id].row, reqs[id].slot);

    // the bursts of one pick follow each other, with nothing in between
    if (seq_left > 0) begin
      if (id != seq_id || c.first)
        fail($sformatf("burst of %0d inside the burst sequence of %0d", id, seq_id));
      seq_left--;
    end else if (!c.first) begin
      fail($sformatf("request %0d burst without first flag outside a sequence", id));
    end

    // fields of every burst
    if (c.etype != reqs[id].kind) fail($sformatf("request %0d carries the wrong entry type", id));
    if (c.retry != reqs[id].retried) fail($sformatf("request %0d retry flag wrong", id));
    if (int'(c.row) != reqs[id].row || int'(c.bank) != reqs[id].bank)
      fail($sformatf("request %0d issued to the wrong bank or row", id));
    if (!is_fwd && open_bank_row[reqs[id].bank] != reqs[id].row)
      fail($sformatf("request %0d issued to a bank without its row open", id));

    // the pick follows the registered lookup
    if (c.first) begin
      bit read_dir;
      read_dir = !is_write && !is_fwd;
      if (reqs[id].qidx != NONE && reqs[id].qidx != q &&
          (reqs[id].kind == ENTRY_CHECK_WB || reqs[id].kind == ENTRY_SCRUB ||
           reqs[id].t_first != NONE))
        fail($sformatf("request %0d changed entry", id));
      reqs[id].qidx = q;
      if (c.alloc != !chk_hit_q[q])
        fail($sformatf("request %0d alloc flag against the lookup", id));
      if (c.cidx != chk_idx_q[q]) fail($sformatf("request %0d cache index against the lookup", id));
      if (chk_block_q[q] && !is_fwd) fail($sformatf("blocked request %0d picked", id));
      if (read_dir && c.check != chk_fill_q[q])
        fail($sformatf("request %0d check burst against the lookup", id));
      if (!read_dir && !(is_write && reqs[id].kind == ENTRY_CHECK_WB) && c.check)
        fail($sformatf("request %0d has a check burst in the wrong direction", id));
      seq_id   = id;
      seq_left = reqs[id].kind == ENTRY_CHECK_WB ? 0 : (c.check ? 2 : 1);
      if (!is_fwd) apply_pick();
    end else if (reqs[id].qidx != q) begin
      fail($sformatf("request %0d changed entry", id));
    end

    // check bursts: a fill ahead of the data, or a write-back alone
    if (c.check) begin
      if (!c.first || c.half) fail($sformatf("request %0d check burst not first", id));
      if (int'(c.col) != int'(CHECK_COL_BASE) + reqs[id].slot / 4)
        fail($sformatf("request %0d check burst to column %0d", id, c.col));
      if (is_write) begin
        if (reqs[id].kind != ENTRY_CHECK_WB || c.op != COL_WR || !c.last)
          fail($sformatf("request %0d write of the check column is not a lone WR", id));
        if (reqs[id].slot % 4 != 0) fail("write-back slot not at a group start");
        finish(id);
        reqs[id].t_first = cycle;
        reqs[id].t_last = cycle;
        int_owner[q] = NONE;
        wb_count++;
      end else begin
        if (c.op != COL_RD || c.last) fail($sformatf("request %0d fill is not a leading RD", id));
        reqs[id].pass_fill = 1;
        fill_count++;
      end
      log_column(c, id, is_write);
      return;
    end
    if (reqs[id].kind == ENTRY_CHECK_WB) begin
      fail($sformatf("write-back %0d issued a data burst", id));
      return;
    end

    // data bursts
    want_write = reqs[id].write_phase;
    if (want_write != is_write) fail($sformatf("request %0d issued in the wrong direction", id));
    if (reqs[id].merging) fail($sformatf("request %0d issued while its merge is pending", id));
    if (reqs[id].half_done[h]) fail($sformatf("request %0d half %0d issued twice", id, h));
    if (h == 1 && !reqs[id].half_done[0]) fail($sformatf("request %0d half 1 before half 0", id));
    if (int'(c.col) != 2 * reqs[id].slot + h)
      fail($sformatf("request %0d issued to the wrong column", id));
    if (c.last != (h == 1)) fail($sformatf("request %0d last flag wrong", id));
    if (h == 1 && reqs[id].fwd != is_fwd) fail($sformatf("request %0d mixes forward and read", id));
    if (c.op == COL_RDA && reqs[id].kind != ENTRY_READ)
      fail($sformatf("read phase of %0d closed its row", id));

    // a write line starts only after every older request of its line
    if (h == 0 && reqs[id].t_first == NONE && reqs[id].write) begin
      foreach (line_reqs[key][k]) begin
        int older;
        older = line_reqs[key][k];
        if (older < id && !complete(older))
          fail($sformatf("write line %0d overtakes older request %0d of its line", id, older));
      end
    end

    if (is_write) begin
      if (c.wdb_idx != WDB_IDX_W'(reqs[id].wdb)) fail($sformatf("write %0d wrong buffer slot", id));
      if (reqs[id].kind == ENTRY_SCRUB) begin
        int seen;
        // the scrub writes back what it read, which must still be the newest data
        seen = dev_data.exists(2 * key + h) ? dev_data[2*key+h] : NONE;
        if (seen != reqs[id].writer)
          fail($sformatf("scrub %0d writes over data of %0d, read %0d", id, seen, reqs[id].writer));
      end else begin
        dev_data[2*key+h] = id;
      end
    end else if (is_fwd) begin
      int w;
      w = reqs[id].writer;
      if (w == NONE || !reqs[w].full) begin
        fail($sformatf("read %0d forwarded without a full older write", id));
      end else begin
        if (c.wdb_idx != WDB_IDX_W'(reqs[w].wdb))
          fail($sformatf("read %0d forwarded from slot %0d, wanted %0d", id, c.wdb_idx, reqs[w].wdb
               ));
        if (reqs[w].half_done[0]) fail($sformatf("read %0d forwarded from a started write", id));
      end
      reqs[id].fwd = 1;
    end else begin
      int seen;
      seen = dev_data.exists(2 * key + h) ? dev_data[2*key+h] : NONE;
      if (seen != reqs[id].writer)
        fail($sformatf("read %0d half %0d sees write %0d, wanted %0d", id, h, seen, reqs[id].writer
             ));
    end

    reqs[id].half_done[h] = 1;
    if (h == 0 && reqs[id].t_first == NONE) reqs[id].t_first = cycle;
    if (h == 1) reqs[id].t_last = cycle;
    if (!is_write && h == 1) begin
      ret_t r;
      r.id = id;
      r.fwd = is_fwd;
      r.bursts = reqs[id].pass_fill ? 3 : 2;
      r.due = cycle + (is_fwd ? 2 : int'(cfg_timing.rl) + 2) + $urandom_range(0, ret_extra_max);
      if (r.due <= last_due) r.due = last_due + 1;
      last_due = r.due;
      ret_fifo.push_back(r);
      reqs[id].pass_fill = 0;
    end
    if (is_write && h == 1) begin
      int k;
      k = reqs[id].cidx;
      if (k != NONE) begin
        cbc[k].line_valid[reqs[id].slot%4] = 1;
        cbc[k].dirty = 1;
        cbc_unpin(id);
      end
      finish(id);
      wdb_owner[reqs[id].wdb] = NONE;
      if (reqs[id].tag != NONE) tag_owner[reqs[id].tag] = NONE;
      if (reqs[id].kind == ENTRY_SCRUB) int_owner[q] = NONE;
    end
    if (is_fwd && h == 0) fwd_count++;
    log_column(c, id, is_write);
  endfunction

  // the outcome of a line's decode
  function automatic void read_done(int id, rd_result_e result);
    int key;
    if (reqs[id].done || !reqs[id].half_done[1] || reqs[id].write_phase) begin
      fail($sformatf("read done for request %0d that has no read in flight", id));
      return;
    end
    if (!reqs[id].fwd) cbc_unpin(id);
    key = line_key(reqs[id].bank, reqs[id].row, reqs[id].slot);
    unique case (result)
      RD_RETRY: begin
        int k;
        k = reqs[id].cidx;
        if (k != NONE) cbc[k].line_valid[reqs[id].slot%4] = 0;
        reqs[id].retried = 1;
        reqs[id].t_active = cycle;
        reqs[id].half_done[0] = 0;
        reqs[id].half_done[1] = 0;
        retry_count++;
      end
      RD_MERGE: begin
        merge_t m;
        reqs[id].merging = 1;
        merging_entry[reqs[id].qidx] = id;
        m.id = id;
        m.due = cycle + $urandom_range(1, 6);
        if (merge_fifo.size() > 0 && m.due <= merge_fifo[$].due) m.due = merge_fifo[$].due + 1;
        merge_fifo.push_back(m);
      end
      default: begin
        finish(id);
        if (reqs[id].kind == ENTRY_SCRUB) begin
          wdb_owner[reqs[id].wdb]  = NONE;
          int_owner[reqs[id].qidx] = NONE;
          scrub_final_count++;
        end else begin
          tag_owner[reqs[id].tag] = NONE;
          foreach (line_reqs[key][k]) begin
            int older;
            older = line_reqs[key][k];
            if (older < id && reqs[older].kind == ENTRY_READ && !complete(older) && !reqs[id].fwd)
              fail($sformatf("read %0d done before older read %0d", id, older));
          end
        end
      end
    endcase
  endfunction

  function automatic void merge_seen(int qidx);
    int id;
    id = merging_entry.exists(qidx) ? merging_entry[qidx] : NONE;
    if (id == NONE || !reqs[id].merging) begin
      fail($sformatf("merge done for entry %0d without a merge", qidx));
      return;
    end
    merging_entry.delete(qidx);
    reqs[id].merging = 0;
    reqs[id].write_phase = 1;
    reqs[id].half_done[0] = 0;
    reqs[id].half_done[1] = 0;
    reqs[id].t_merge = cycle;
    reqs[id].t_active = cycle;
    merge_count++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int events;

      // pending writes: the count of the previous cycle's events, then this cycle's
      if (int'(txq_wr_pending) != wr_expected)
        fail($sformatf("pending write count %0d, expected %0d", txq_wr_pending, wr_expected));
      events = 0;
      if (ins_valid && ins_ready && ins_req.write && ins_req.word_part == '0) events++;
      if (int_valid && int_ready && int_req.etype == ENTRY_CHECK_WB) events++;
      if (merge_done_valid) events++;
      if ((col_issue.op == COL_WR || col_issue.op == COL_WRA) && col_issue.last) events--;
      wr_expected += events;

      if (cbc_stall && col_issue.op == COL_WR && col_issue.check &&
          int'(txq_wr_pending) < int'(cfg_sched.wr_high))
        forced_wb++;
      check_row(row_cmd);
      check_column(col_issue);
      if (col_issue.op == COL_RDA || col_issue.op == COL_WRA) open_bank_row[col_issue.bank] = NONE;
      if (col_issue.op == COL_RD || col_issue.op == COL_RDA) rd_outstanding++;
      if (col_issue.op == COL_FWD) fwd_outstanding++;
      // the commands come from the scheduler's register, a cycle after their choice
      if ((col_issue.op == COL_RD || col_issue.op == COL_RDA) && !rd_credit_q)
        fail("read issued without a read credit");
      if (col_issue.op == COL_FWD && !col_issue.half && !fwd_credit_q)
        fail("forward issued without forward credits");
      if (!enable_q && (col_issue.op != COL_NOP || (row_cmd.op != ROW_NOP && !init_ready)))
        fail("command other than initialization while disabled");
      if (rd_done_valid) read_done(done_id, rd_done_result);
      if (merge_done_valid) merge_seen(int'(merge_done_qidx));
    end
    cycle <= cycle + 1;
  end

  logic enable_q;
  logic rd_credit_q;
  logic fwd_credit_q;

  // a read that attaches while the write's first burst is chosen or in the register
  int   attach_undone = 0;
  int   attach_undone_late = 0;

  always @(posedge clk) begin
    if (rst_n && u_txq.attach_cancel) attach_undone++;
    if (rst_n && u_txq.attach_late) attach_undone_late++;
  end

  always @(posedge clk) begin
    enable_q     <= enable;
    rd_credit_q  <= rd_credit_ok;
    fwd_credit_q <= fwd_credit_ok;
  end

  function automatic void check_row(row_cmd_t r);
    if (r.op == ROW_NOP) return;
    if (r.par != 1'b0) fail("row command parity not zero");
    row_log_t.push_back(cycle);
    row_log_cmd.push_back(r);
    row_log_hits.push_back(r.op == ROW_PRE && open_bank_row[r.bank] != NONE ? queued_row_hits(
                           int'(r.bank), open_bank_row[r.bank]) : 0);
    unique case (r.op)
      ROW_ACT: open_bank_row[r.bank] = int'(r.row);
      ROW_PRE: open_bank_row[r.bank] = NONE;
      ROW_PREA, ROW_REF: foreach (open_bank_row[b]) open_bank_row[b] = NONE;
      default: ;
    endcase
  endfunction

  // refresh request driver

  typedef enum int {
    REF_IDLE,
    REF_CLOSE,
    REF_ISSUE,
    REF_ALL_CLOSE,
    REF_ALL_ISSUE
  } ref_state_e;

  ref_state_e ref_state;
  int         ref_period;
  int         ref_timer;
  int         ref_bank_next;
  int         ref_grants;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_state <= REF_IDLE;
      ref_valid <= 1'b0;
      ref_cmd <= '0;
      ref_urgent <= 1'b0;
      ref_hold <= '0;
      ref_timer <= 0;
    end else begin
      if (ref_gnt) ref_grants++;
      unique case (ref_state)
        REF_IDLE: begin
          // like the refresh engine, urgency only stands while a refresh is pending
          ref_hold   <= '0;
          ref_valid  <= 1'b0;
          ref_urgent <= 1'b0;
          if (ref_period > 0 && enable) begin
            ref_timer <= ref_timer + 1;
            if (ref_timer >= ref_period) begin
              ref_timer  <= 0;
              ref_urgent <= $urandom_range(0, 3) == 0;
              if ($urandom_range(0, 7) == 0) begin
                ref_state <= REF_ALL_CLOSE;
                ref_hold  <= '1;
                ref_valid <= 1'b1;
                ref_cmd   <= '{op: ROW_PREA, bank: '0, row: '0, par: 1'b0};
              end else begin
                ref_state <= REF_CLOSE;
                ref_hold <= '0;
                ref_hold[ref_bank_next] <= 1'b1;
                ref_valid <= 1'b1;
                ref_cmd <= '{op: ROW_PRE, bank: MAX_BANK_W'(ref_bank_next), row: '0, par: 1'b0};
              end
            end
          end
        end
        REF_CLOSE: begin
          // skip the precharge when the bank is already closed
          if (ref_gnt || !bank_open[ref_bank_next]) begin
            ref_state <= REF_ISSUE;
            ref_cmd   <= '{op: ROW_REFPB, bank: MAX_BANK_W'(ref_bank_next), row: '0, par: 1'b0};
          end
        end
        // like the refresh engine, ask for the PRE again while the bank shows open, because
        // an ACT chosen before the hold reaches the tracker a cycle later
        REF_ISSUE: begin
          if (ref_gnt) begin
            ref_state <= REF_IDLE;
            ref_valid <= 1'b0;
            ref_hold <= '0;
            ref_bank_next <= (ref_bank_next + 1) % NUM_BANKS;
          end else if (bank_open[ref_bank_next]) begin
            ref_state <= REF_CLOSE;
            ref_cmd   <= '{op: ROW_PRE, bank: MAX_BANK_W'(ref_bank_next), row: '0, par: 1'b0};
          end
        end
        REF_ALL_CLOSE: begin
          if (ref_gnt) begin
            ref_state <= REF_ALL_ISSUE;
            ref_cmd   <= '{op: ROW_REF, bank: '0, row: '0, par: 1'b0};
          end
        end
        REF_ALL_ISSUE: begin
          if (ref_gnt) begin
            ref_state <= REF_IDLE;
            ref_valid <= 1'b0;
            ref_hold  <= '0;
          end
        end
        default: ref_state <= REF_IDLE;
      endcase
    end
  end

  // weak-row driver: pushes, acknowledgements and the row-slot monitor

  localparam int ACK_LATENCY = 6;

  typedef struct {
    int bank;
    int row;
    int t_push;
    int deadline;
    int t_act;
    bit late;
  } weak_t;

  weak_t    weak_rows          [          $];
  weak_t    weak_wanted        [          $];
  row_cmd_t ack_pipe           [ACK_LATENCY];
  int       weak_urgent_grants;
  int       weak_high_grants;
  int       weak_idle_grants;
  int       weak_pre_hits;
  int       weak_missed_events;
  // the grant and the command come from the scheduler's register, so they answer the request
  // of the previous cycle, and the one before it holds the banks for a host ACT
  bit       prev_wk_valid;
  row_cmd_t prev_wk_cmd;
  bit       prev_wk_urgent;
  bit       prev_wk_high;
  bit       prev2_wk_valid;
  row_cmd_t prev2_wk_cmd;
  bit       prev2_wk_urgent;

  assign ack_cmd = ack_pipe[ACK_LATENCY-1];

  function automatic void want_weak(int bank, int row);
    weak_t w;
    w.bank = bank;
    w.row = row;
    w.t_push = NONE;
    w.deadline = NONE;
    w.t_act = NONE;
    w.late = 0;
    weak_wanted.push_back(w);
  endfunction

  // a host request that stage 1 has seen for the bank, judged with a cycle of margin
  function automatic bit bank_has_request(int bank);
    foreach (reqs[id]) begin
      if (reqs[id].bank == bank && reqs[id].t_active <= cycle - 3 &&
          ((!reqs[id].done && !reqs[id].merging && !reqs[id].half_done[1]) ||
           reqs[id].t_last >= cycle - 1))
        return 1;
    end
    return 0;
  endfunction

  function automatic void weak_act_seen(int bank, int row);
    foreach (weak_rows[k]) begin
      if (weak_rows[k].t_act == NONE && weak_rows[k].t_push != NONE &&
          weak_rows[k].bank == bank && weak_rows[k].row == row) begin
        weak_rows[k].t_act = cycle;
        if (cycle > weak_rows[k].deadline)
          fail($sformatf(
               "weak row %0d/%0d activated %0d cycles after its deadline",
               bank,
               row,
               cycle - weak_rows[k].deadline
               ));
      end
    end
  endfunction

  function automatic void check_weak_grant();
    int b;
    b = int'(row_cmd.bank);
    if (row_cmd != prev_wk_cmd) fail("weak-row grant does not issue the requested command");
    if (prev_wk_urgent) weak_urgent_grants++;
    else if (prev_wk_high) weak_high_grants++;
    else weak_idle_grants++;
    if (row_cmd.op == ROW_PRE) begin
      if (!prev2_wk_valid || prev2_wk_cmd.op != ROW_PRE || prev2_wk_cmd.bank != row_cmd.bank)
        fail("weak-row PRE granted before it was shown for a cycle");
      if (!prev_wk_urgent && !prev_wk_high) fail("weak-row PRE granted at normal priority");
      // the tracker still shows the row this PRE closes
      if (bank_open[b] && queued_row_hits(b, int'(open_row[b])) > 0) begin
        weak_pre_hits++;
        if (!prev_wk_urgent) fail("weak-row PRE closed a row with queued hits without urgency");
      end
    end else if (!prev_wk_urgent && !prev_wk_high && bank_has_request(b)) begin
      fail($sformatf("normal-priority weak-row ACT to bank %0d, which has host requests", b));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      push_row   <= '0;
      foreach (ack_pipe[i]) ack_pipe[i] <= '0;
      prev_wk_valid   <= 1'b0;
      prev_wk_cmd     <= '0;
      prev_wk_urgent  <= 1'b0;
      prev_wk_high    <= 1'b0;
      prev2_wk_valid  <= 1'b0;
      prev2_wk_cmd    <= '0;
      prev2_wk_urgent <= 1'b0;
    end else begin
      // a push is taken at the edge; a row open at that moment is served at once
      if (push_valid && push_ready) begin
        weak_t w;
        int    b;
        w = weak_wanted.pop_front();
        b = int'(push_row.bank);
        w.t_push = cycle;
        w.deadline = cycle + int'(wk_window);
        if (bank_open[b] && int'(open_row[b]) == int'(push_row.row)) w.t_act = cycle;
        weak_rows.push_back(w);
      end
      push_valid <= weak_wanted.size() > 0;
      if (weak_wanted.size() > 0) begin
        push_row <= '{
            bank: MAX_BANK_W'(weak_wanted[0].bank),
            row: MAX_ROW_W'(weak_wanted[0].row)
        };
      end

      // acknowledge every row command a fixed time after its choice
      ack_pipe[0] <= row_cmd;
      for (int i = 1; i < ACK_LATENCY; i++) ack_pipe[i] <= ack_pipe[i-1];

      // the monitor sees the row command of this cycle
      if (wk_gnt) check_weak_grant();
      if (row_cmd.op == ROW_ACT) begin
        weak_act_seen(int'(row_cmd.bank), int'(row_cmd.row));
        if (!wk_gnt && prev2_wk_valid && prev2_wk_urgent && prev2_wk_cmd.bank == row_cmd.bank)
          fail("host ACT to a bank held by an urgent weak-row entry");
      end
      if (wk_gnt && prev_wk_cmd.op == ROW_PRE && col_issue.op != COL_NOP &&
          col_issue.op != COL_FWD && col_issue.bank == prev_wk_cmd.bank)
        fail("column command to the bank of a weak-row PRE in the same cycle");
      foreach (weak_rows[k]) begin
        if (weak_rows[k].t_act == NONE && !weak_rows[k].late && cycle > weak_rows[k].deadline) begin
          weak_rows[k].late = 1;
          fail($sformatf(
               "weak row %0d/%0d not activated by its deadline", weak_rows[k].bank, weak_rows[k].row
               ));
        end
      end
      if (dlq_missed) weak_missed_events++;
      prev_wk_valid   <= wk_valid;
      prev_wk_cmd     <= wk_cmd;
      prev_wk_urgent  <= wk_urgent;
      prev_wk_high    <= wk_high;
      prev2_wk_valid  <= prev_wk_valid;
      prev2_wk_cmd    <= prev_wk_cmd;
      prev2_wk_urgent <= prev_wk_urgent;
    end
  end

  function automatic int weak_open();
    int n;
    n = weak_wanted.size();
    foreach (weak_rows[k]) if (weak_rows[k].t_act == NONE) n++;
    return n;
  endfunction

  task automatic drain_weak(int limit = 100000);
    int guard;
    guard = 0;
    while (weak_open() > 0) begin
      @(posedge clk);
      guard++;
      if (guard > limit) begin
        fail($sformatf("%0d weak rows never activated", weak_open()));
        break;
      end
    end
  endtask

  // test control

  function automatic void clear_books();
    reqs.delete();
    last_writer.delete();
    dev_data.delete();
    line_reqs.delete();
    ins_fifo.delete();
    wb_fifo.delete();
    scrub_fifo.delete();
    ret_fifo.delete();
    merge_fifo.delete();
    group_writes.delete();
    merging_entry.delete();
    col_log_check.delete();
    col_log_t.delete();
    col_log_write.delete();
    col_log_op.delete();
    col_log_id.delete();
    row_log_t.delete();
    row_log_cmd.delete();
    row_log_hits.delete();
    for (int t = 0; t < NUM_TAGS; t++) tag_owner[t] = NONE;
    for (int w = 0; w < NUM_WDB; w++) wdb_owner[w] = NONE;
    for (int q = 0; q < int'(NUM_ENTRIES); q++) int_owner[q] = NONE;
    foreach (cbc[k]) begin
      cbc[k].valid = 0;
      cbc[k].key   = 0;
      foreach (cbc[k].line_valid[l]) cbc[k].line_valid[l] = 0;
      cbc[k].pin = 0;
      cbc[k].dirty = 0;
      cbc[k].wb_queued = 0;
    end
    foreach (open_bank_row[b]) open_bank_row[b] = NONE;
    rd_outstanding = 0;
    fwd_outstanding = 0;
    seq_id = NONE;
    seq_left = 0;
    wr_expected = 0;
    last_due = 0;
    fwd_count = 0;
    fill_count = 0;
    wb_count = 0;
    retry_count = 0;
    merge_count = 0;
    scrub_final_count = 0;
    wb_with_host = 0;
    blocked_cycles = 0;
    forced_wb = 0;
    scrubs_held = 0;
    ref_grants = 0;
    next_id = 0;
    weak_rows.delete();
    weak_wanted.delete();
    weak_urgent_grants = 0;
    weak_high_grants = 0;
    weak_idle_grants = 0;
    weak_pre_hits = 0;
    weak_missed_events = 0;
  endfunction

  task automatic start_test(string name, cfg_timing_t timing, cfg_sched_t sched);
    $display("tb: test %s", name);
    rst_n = 1'b0;
    enable = 1'b0;
    init_valid = 1'b0;
    cfg_timing = timing;
    cfg_sched = sched;
    rd_credit_limit = 64;
    credit_stall_pct = 0;
    ret_extra_max = 0;
    retry_pct = 0;
    scrub_fix_pct = 50;
    cbc_cap = CBC_MAX;
    wb_enable = 1;
    stall_only = 0;
    ref_period = 0;
    ref_bank_next = 0;
    wk_window = RET_DEFAULT.window;
    wk_urgent_slack = RET_DEFAULT.urgent;
    repeat (4) @(posedge clk);
    clear_books();
    u_checker.clear();
    @(negedge clk);
    // every control output is inactive in reset
    if (ins_ready || int_ready || txq_ins_valid || txq_ins_conflict || txq_issue != '0 || init_ready ||
        ref_gnt || row_cmd.op != ROW_NOP || col_issue.op != COL_NOP || queued_hits != '0) begin
      fail("control output active in reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic run_init();
    row_cmd_t steps[3];
    steps[0] = '{op: ROW_PREA, bank: '0, row: '0, par: 1'b0};
    steps[1] = '{op: ROW_REF, bank: '0, row: '0, par: 1'b0};
    steps[2] = '{op: ROW_MRS, bank: 5'd1, row: 16'h0005, par: 1'b0};
    foreach (steps[s]) begin
      init_cmd   <= steps[s];
      init_valid <= 1'b1;
      do @(posedge clk); while (!init_ready);
      if (row_cmd != steps[s]) fail("initialization command not on the row slot");
    end
    init_valid <= 1'b0;
  endtask

  task automatic enable_now();
    enable <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_inserted();
    int guard;
    guard = 0;
    while (ins_fifo.size() > 0 || ins_valid || scrub_fifo.size() > 0 || wb_fifo.size() > 0 ||
           int_valid) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        fail($sformatf(
             "insert stalled, %0d host, %0d scrub and %0d write-back lines waiting",
             ins_fifo.size(),
             scrub_fifo.size(),
             wb_fifo.size()
             ));
        dump_queue();
        $fatal(1, "tb: hang while inserting");
      end
    end
  endtask

  task automatic drain(int limit = 100000);
    int guard;
    wait_inserted();
    guard = 0;
    while (outstanding() > 0 || ret_fifo.size() > 0 || merge_fifo.size() > 0 ||
           wb_fifo.size() > 0 || int_valid || (wb_enable && cbc_busy())) begin
      @(posedge clk);
      guard++;
      if (guard > limit) begin
        fail($sformatf("%0d requests never finished", outstanding()));
        dump_queue();
        $fatal(1, "tb: hang while draining");
      end
    end
    repeat (8) @(posedge clk);
    if (txq_valid != '0) fail("queue entries left after every request finished");
    if (txq_wr_pending != '0) fail("pending write count not zero after the drain");
  endtask

  function automatic void dump_queue();
    for (int i = 0; i < int'(NUM_ENTRIES); i++) begin
      if (txq_valid[i]) begin
        $display(
            "  entry %0d type %0d write %0d fwd %0d ready %0d hit %0d phase %0d rmw %0d bank %0d row %0d slot %0d pred %0d/%0d fcount %0d done %0d chk %0d%0d%0d/%0d",
            i, txq_entries[i].etype, txq_entries[i].write, txq_entries[i].fwd,
            txq_entries[i].ready, txq_entries[i].row_hit, txq_entries[i].phase, txq_entries[i].rmw,
            txq_entries[i].bank, txq_entries[i].row, txq_entries[i].slot, u_txq.pred_valid_q[i],
            u_txq.pred_idx_q[i], u_txq.fwd_count_q[i], u_txq.done_q[i], chk_hit[i], chk_fill[i],
            chk_block[i], chk_idx[i]);
      end
    end
    $display("  last column %0d", col_log_t[$]);
    for (int k = row_log_t.size() - 12; k < row_log_t.size(); k++)
    $display("  row %0d %p", row_log_t[k], row_log_cmd[k]);
    $display("  bank_open %b dir_write %0d cont %0d %p", bank_open, u_sched.dir_write_q,
             u_sched.cont_valid_q, u_sched.cont_q);
    $display("  rd_out %0d fwd_out %0d ref_state %0d ref_valid %0d ref_cmd %p hold %b",
             rd_outstanding, fwd_outstanding, ref_state, ref_valid, ref_cmd, ref_hold);
    $display("  rd_ok %b wr_ok %b act_ok %b pre_ok %b", rd_ok, wr_ok, act_ok, pre_ok);
    $display("  faw %b rrd_l %b rrd_s %b rp %b rc %b refpb_busy %b", u_timing.faw_ok,
             u_timing.rrd_l_done, u_timing.rrd_s_done, u_timing.rp_done, u_timing.rc_done,
             u_timing.refpb_busy_q);
    $display("  row_cmd %p act_event %0d faw_ptr %0d faw_done %b", row_cmd, u_timing.act_event,
             u_timing.faw_ptr_q, u_timing.faw_done);
    $display("  faw0 count %0d done %0d cycles %0d tfaw %0d rst %0d",
             u_timing.g_faw[0].u_faw.count_q, u_timing.g_faw[0].u_faw.done_q,
             u_timing.g_faw[0].u_faw.cycles_i, cfg_timing.tfaw, rst_n);
  endfunction

  // a write that is not full is a read-modify-write
  function automatic void want(bit write, bit full, int bank, int row, int slot);
    want_t w;
    w.kind = !write ? ENTRY_READ : (full ? ENTRY_WRITE : ENTRY_RMW);
    w.full = full;
    w.bank = bank;
    w.row  = row;
    w.slot = slot;
    ins_fifo.push_back(w);
  endfunction

  // a write of whole words, not all of them, which needs no read and forwards nothing
  function automatic void want_words(int bank, int row, int slot);
    want_t w;
    w.kind = ENTRY_WRITE;
    w.full = 0;
    w.bank = bank;
    w.row  = row;
    w.slot = slot;
    ins_fifo.push_back(w);
  endfunction

  function automatic void want_scrub(int bank, int row, int slot);
    want_t w;
    w.kind = ENTRY_SCRUB;
    w.full = 0;
    w.bank = bank;
    w.row  = row;
    w.slot = slot;
    scrub_fifo.push_back(w);
  endfunction

  cfg_sched_t sched_base;

  // tests

  task automatic test_stream_one_bank();
    int lines;
    int first;
    int last;
    int count;
    start_test("stream_one_bank", TIMING_DEFAULT, sched_base);
    lines = 28;
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < lines; s++) want(0, 1, 0, 5, s);
    end
    fork
      run_init();
      repeat (60) @(posedge clk);
    join
    enable_now();
    drain();
    first = NONE;
    count = 0;
    foreach (col_log_t[k]) begin
      if (first == NONE) first = col_log_t[k];
      last = col_log_t[k];
      count++;
    end
    $display("tb: one-bank stream %0d bursts in %0d cycles, %0d check bursts", count,
             last - first + 1, fill_count);
    if (count != 6 * lines + fill_count) fail("one-bank stream lost bursts");
    if (fill_count != lines / 4) fail("one-bank stream does not fill each check group once");
    if (last - first + 1 != count) fail("one-bank stream has a gap in the column slot");
  endtask

  task automatic test_stream_banks();
    int  n;
    int  first;
    int  last;
    int  count;
    real util;
    start_test("stream_banks", TIMING_DEFAULT, sched_base);
    n = 512;
    for (int i = 0; i < n; i++) want(0, 1, (i / 4) % NUM_BANKS, 10 + i / (4 * NUM_BANKS), i % 4);
    run_init();
    enable_now();
    drain();
    first = col_log_t[0];
    last  = col_log_t[$];
    count = col_log_t.size();
    util  = real'(count) / real'(last - first + 1);
    $display("tb: multi-bank stream %0d bursts in %0d cycles, %0.3f of the column slot", count,
             last - first + 1, util);
    if (count != 2 * n + fill_count) fail("multi-bank stream lost bursts");
    if (fill_count != n / 4) fail("multi-bank stream does not fill each check group once");
    if (util < 0.95) fail("multi-bank stream does not open rows ahead of use");
  endtask

  task automatic test_watermark();
    cfg_sched_t s;
    int first_wr;
    int last_rd;
    int runs[$];
    bit run_write[$];
    s = sched_base;
    s.wr_high = 7'd12;
    s.wr_low = 7'd4;
    s.min_batch = 6'd8;

    // below the high watermark every read goes first
    start_test("watermark_hold", TIMING_DEFAULT, s);
    wb_enable = 0;
    for (int i = 0; i < 11; i++) want(1, 1, 1, 4, i);
    for (int i = 0; i < 10; i++) want(0, 1, 2, 3, i);
    wait_inserted();
    run_init();
    enable_now();
    drain();
    first_wr = 1 << 30;
    last_rd  = 0;
    foreach (col_log_t[k]) begin
      if (col_log_write[k] && col_log_t[k] < first_wr) first_wr = col_log_t[k];
      if (!col_log_write[k]) last_rd = col_log_t[k];
    end
    if (first_wr < last_rd) fail("write issued below the high watermark while reads were queued");

    // at the high watermark writes drain to the low one in batches
    start_test("watermark_drain", TIMING_DEFAULT, s);
    wb_enable = 0;
    for (int i = 0; i < 14; i++) want(1, 1, 1, 4, i);
    for (int i = 0; i < 12; i++) want(0, 1, 2, 3, i);
    wait_inserted();
    run_init();
    enable_now();
    drain();
    foreach (col_log_t[k]) begin
      if (runs.size() == 0 || run_write[$] != col_log_write[k]) begin
        runs.push_back(0);
        run_write.push_back(col_log_write[k]);
      end
      runs[$]++;
    end
    foreach (runs[k])
      $display("tb: batch %0d %s %0d bursts", k, run_write[k] ? "write" : "read", runs[k]);
    // the drain that starts with reads queued stops at the low watermark
    for (int k = 0; k < runs.size(); k++) begin
      bit last_of_kind;
      last_of_kind = 1;
      for (int j = k + 1; j < runs.size(); j++) if (run_write[j] == run_write[k]) last_of_kind = 0;
      if (!last_of_kind && runs[k] < 8) fail($sformatf("batch %0d shorter than min_batch", k));
    end
    if (runs.size() < 3) begin
      fail("watermark drain did not alternate directions");
    end else begin
      int drain;
      drain = run_write[0] ? runs[0] : runs[1];
      if (drain < 20 || drain > 22) fail("write drain did not stop at the low watermark");
    end

    // a turn to writes because no read is ready is no drain, so reads that
    // arrive later take the direction back after the minimum batch
    s.wr_high = 7'd16;
    s.wr_low = 7'd2;
    s.min_batch = 6'd2;
    start_test("watermark_no_drain", TIMING_DEFAULT, s);
    wb_enable = 0;
    for (int i = 0; i < 12; i++) want(1, 1, 1, 4, i);
    wait_inserted();
    run_init();
    enable_now();
    while (col_log_t.size() < 2) @(posedge clk);
    for (int i = 0; i < 2; i++) want(0, 1, 1, 4, 12 + i);
    drain();
    begin
      int writes_first;
      writes_first = 0;
      while (writes_first < col_log_write.size() && col_log_write[writes_first]) writes_first++;
      $display("tb: %0d write bursts before the first read", writes_first);
      if (writes_first > 12)
        fail("writes drained to the low watermark after a turn with no read ready");
    end
  endtask

  task automatic test_page_close();
    cfg_sched_t s;
    int t_rd;
    int t_pre;
    s = sched_base;
    s.auto_pre = 1'b0;
    start_test("page_close", TIMING_DEFAULT, s);
    run_init();
    enable_now();

    // limit starts at idle_min, doubles on a reopen, halves on a conflict
    want(0, 1, 3, 7, 0);
    drain();
    check_close(3, 8, "first close");
    want(0, 1, 3, 7, 1);
    drain();
    check_close(3, 16, "close after a reopen");
    want(0, 1, 3, 7, 2);
    wait_first_burst();
    want(0, 1, 3, 9, 0);
    drain();
    check_close(3, 16, "close after a conflict");

    // the last hit closes its row itself while the limit is at idle_min
    s.auto_pre = 1'b1;
    start_test("auto_precharge", TIMING_DEFAULT, s);
    run_init();
    enable_now();
    want(0, 1, 5, 2, 0);
    drain();
    if (col_log_op[$] != COL_RDA) fail("lone row hit did not use RDA");
    want(0, 1, 5, 2, 1);
    drain();
    if (col_log_op[$] != COL_RD) fail("RDA used after the row was reopened");
    t_rd = col_log_t[$];
    repeat (60) @(posedge clk);
    t_pre = find_row(ROW_PRE, 5, t_rd);
    if (t_pre == NONE) fail("row not closed after the idle limit");
  endtask

  task automatic wait_first_burst();
    int n;
    n = col_log_t.size();
    while (col_log_t.size() == n) @(posedge clk);
  endtask

  function automatic int find_row(row_op_e op, int bank, int after);
    foreach (row_log_t[k]) begin
      if (row_log_t[k] > after && row_log_cmd[k].op == op && int'(row_log_cmd[k].bank) == bank)
        return row_log_t[k];
    end
    return NONE;
  endfunction

  // the close lands limit cycles after the bank went idle, plus the pipeline
  task automatic check_close(int bank, int limit, string what);
    int t_rd;
    int t_pre;
    repeat (limit + 40) @(posedge clk);
    t_rd  = col_log_t[$];
    t_pre = find_row(ROW_PRE, bank, t_rd);
    if (t_pre == NONE) begin
      fail($sformatf("%s: no precharge", what));
    end else begin
      $display("tb: %s after %0d idle cycles", what, t_pre - t_rd);
      if (t_pre - t_rd < limit || t_pre - t_rd > limit + 6)
        fail($sformatf(
             "%s: precharge %0d cycles after the last burst, limit %0d", what, t_pre - t_rd, limit
             ));
    end
  endtask

  task automatic test_dr2_starvation();
    cfg_sched_t s;
    int miss_id;
    int write_id;
    int t_pre;
    int cap;
    s = sched_base;
    cap = 100;
    s.age_cap = 12'(cap);

    // DR-2: a starving miss precharges a bank with queued read hits
    start_test("dr2_starving_miss", TIMING_DEFAULT, s);
    run_init();
    enable_now();
    for (int i = 0; i < 20; i++) want(0, 1, 0, 1, i % 28);
    wait_inserted();
    miss_id = next_id;
    want(0, 1, 0, 2, 0);
    for (int i = 0; i < 400; i++) want(0, 1, 0, 1, (i + 20) % 28);
    wait_inserted();
    drain();
    t_pre = find_row(ROW_PRE, 0, reqs[miss_id].t_ins);
    $display("tb: starving miss waited %0d cycles", reqs[miss_id].t_first - reqs[miss_id].t_ins);
    if (reqs[miss_id].t_first - reqs[miss_id].t_ins > cap + 60)
      fail("starving miss not served within the age cap");
    if (t_pre == NONE || t_pre > reqs[miss_id].t_first) begin
      fail("no precharge for the starving miss");
    end else begin
      foreach (row_log_t[k]) begin
        if (row_log_t[k] == t_pre) begin
          $display("tb: precharge for the starving miss with %0d row hits queued", row_log_hits[k]);
          if (row_log_hits[k] == 0) fail("starving miss precharge met no queued hits");
        end
      end
    end

    // a lone write below the high watermark is served once it starves
    start_test("starving_write", TIMING_DEFAULT, s);
    run_init();
    enable_now();
    for (int i = 0; i < 10; i++) want(0, 1, 2, 1, i);
    wait_inserted();
    write_id = next_id;
    want(1, 1, 3, 1, 0);
    for (int i = 0; i < 400; i++) want(0, 1, 2, 1, (i + 10) % 28);
    drain();
    $display("tb: starving write waited %0d cycles", reqs[write_id].t_first - reqs[write_id].t_ins);
    if (reqs[write_id].t_first - reqs[write_id].t_ins > cap + 60)
      fail("starving write not served within the age cap");
  endtask

  // A starving head of one direction in bank 0, and a line of the same direction in each of
  // the next banks, each behind an open row of the other direction that keeps receiving hits. The column slot
  // must keep issuing and the head must be served.
  localparam int LIVELOCK_BANKS = 4;

  task automatic livelock_case(string name, bit head_write, int cap, cfg_timing_t timing);
    int head_id;
    int first_col;
    int longest_gap;
    int prev_col;
    start_test(name, timing, sched_base);
    cfg_sched.age_cap = 12'(cap);
    run_init();
    enable_now();
    for (int i = 0; i < 16; i++) want(!head_write, 1, i % LIVELOCK_BANKS, 1, i / LIVELOCK_BANKS);
    wait_first_burst();
    head_id = next_id + ins_fifo.size();
    for (int b = 0; b < LIVELOCK_BANKS; b++) want(head_write, 1, b, 2, 0);
    for (int i = 0; i < 400; i++)
      want(!head_write, 1, i % LIVELOCK_BANKS, 1, (i / LIVELOCK_BANKS + 8) % DATA_SLOTS);
    drain(20000);

    longest_gap = 0;
    prev_col = NONE;
    foreach (col_log_t[k]) begin
      if (prev_col != NONE && col_log_t[k] - prev_col > longest_gap)
        longest_gap = col_log_t[k] - prev_col;
      prev_col = col_log_t[k];
    end
    first_col = reqs[head_id].t_first;
    $display("tb: %s head served %0d cycles after insert, longest column gap %0d cycles", name,
             first_col - reqs[head_id].t_ins, longest_gap);
    if (first_col == NONE || first_col - reqs[head_id].t_ins > cap + 200)
      fail($sformatf("%s: starving head not served within the age cap", name));
    if (longest_gap > 100)
      fail($sformatf("%s: column slot idle for %0d cycles", name, longest_gap));
  endtask

  // read-modify-writes to new rows of every bank: the write phases of old lines starve while
  // the reads of young ones open rows and take the ACT slots of the four-activation window
  task automatic livelock_rmw(string name, int cap, int seed);
    int longest_gap;
    int prev_col;
    int last_col;
    start_test(name, TIMING_DEFAULT, sched_base);
    cfg_sched.age_cap = 12'(cap);
    run_init();
    enable_now();
    last_col = cycle;
    for (int i = 0; i < 600; i++) begin
      int unsigned bank;
      int unsigned row;
      int unsigned slot;
      bank = $unsigned($random(seed)) % NUM_BANKS;
      row  = $unsigned($random(seed)) % 200;
      slot = $unsigned($random(seed)) % DATA_SLOTS;
      want(1, 0, bank, row, slot);
      while (ins_fifo.size() > 4) begin
        @(posedge clk);
        if (col_log_t.size() > 0 && col_log_t[$] > last_col) last_col = col_log_t[$];
        if (cycle - last_col > 5000) begin
          fail($sformatf("%s: no column command for 5000 cycles", name));
          dump_queue();
          $fatal(1, "tb: hang in %s", name);
        end
      end
    end
    drain(20000);
    longest_gap = 0;
    prev_col = NONE;
    foreach (col_log_t[k]) begin
      if (prev_col != NONE && col_log_t[k] - prev_col > longest_gap)
        longest_gap = col_log_t[k] - prev_col;
      prev_col = col_log_t[k];
    end
    $display("tb: %s %0d merges, longest column gap %0d cycles", name, merge_count, longest_gap);
    if (merge_count != 600) fail($sformatf("%s: %0d merges for 600 lines", name, merge_count));
    if (longest_gap > 200)
      fail($sformatf("%s: column slot idle for %0d cycles", name, longest_gap));
  endtask

  // whether the row turns in step with the direction depends on the parity of tRP
  task automatic test_livelock();
    cfg_timing_t odd;
    odd = TIMING_DEFAULT;
    odd.trp = TIMING_DEFAULT.trp + 8'd1;
    odd.trc = TIMING_DEFAULT.trc + 8'd1;
    livelock_case("livelock_write_head", 1, 32, TIMING_DEFAULT);
    livelock_case("livelock_read_head", 0, 32, TIMING_DEFAULT);
    livelock_case("livelock_write_head_odd", 1, 32, odd);
    livelock_case("livelock_read_head_odd", 0, 32, odd);
    for (int k = 1; k <= 4; k++) livelock_rmw($sformatf("livelock_rmw_%0d", k), 32, k);
  endtask

  task automatic test_forward();
    int w1;
    int r1;
    int w2;
    int r2;
    start_test("forward", TIMING_DEFAULT, sched_base);
    w1 = 0;
    r1 = 1;
    w2 = 2;
    r2 = 3;
    want(1, 1, 4, 6, 3);
    want(0, 1, 4, 6, 3);
    want(1, 0, 4, 6, 3);
    want(0, 1, 4, 6, 3);
    want(0, 1, 4, 6, 4);
    wait_inserted();
    run_init();
    enable_now();
    drain();
    if (!reqs[r1].fwd) fail("read behind a full write was not forwarded");
    if (reqs[r2].fwd) fail("read behind a partial write was forwarded");
    if (reqs[r2].t_first <= reqs[w2].t_last) fail("read overtook the partial write");
    if (reqs[w2].t_first <= reqs[r1].t_first) fail("write overtook the forwarded read");
    if (reqs[w1].t_first <= reqs[r1].t_first) fail("forward source written before the forward");
  endtask

  // PRE then ACT of another row at the minimum tRP and tRCD, with hits on the
  // closed row still queued; the monitor fails any column to a row not open
  task automatic test_row_turnaround();
    cfg_timing_t t;
    cfg_sched_t s;
    int row[2];
    int turns;
    int pre_hits;
    t = TIMING_DEFAULT;
    t.trcd = 8'd2;
    t.trp = 8'd2;
    t.tras = 8'd3;
    t.trc = 8'd5;
    s = sched_base;
    s.age_cap = 12'd16;
    s.auto_pre = 1'b0;
    s.idle_min = 10'd64;
    s.idle_max = 10'd64;
    start_test("row_turnaround", t, s);
    run_init();
    enable_now();
    row[0] = 4;
    row[1] = 4;
    for (int n = 0; n < 1500; n++) begin
      int b;
      int guard;
      guard = 0;
      while (ins_fifo.size() >= 4 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      if (guard == 20000) begin
        fail("row turnaround stalled");
        dump_queue();
        break;
      end
      b = $urandom_range(0, 1);
      if ($urandom_range(0, 99) < 15) row[b] = (row[b] == 4) ? 9 : 4;
      want($urandom_range(0, 99) < 20, 1, b, row[b], $urandom_range(0, 7));
    end
    drain();

    // count closes with old-row hits queued that reopen another row at tRP
    turns = 0;
    pre_hits = 0;
    foreach (row_log_t[k]) begin
      if (row_log_cmd[k].op == ROW_PRE && row_log_hits[k] > 0) begin
        pre_hits++;
        for (int j = k + 1; j < row_log_t.size() && row_log_t[j] <= row_log_t[k] + 2; j++) begin
          if (row_log_cmd[j].op == ROW_ACT && row_log_cmd[j].bank == row_log_cmd[k].bank &&
              row_log_t[j] == row_log_t[k] + 2)
            turns++;
        end
      end
    end
    $display("tb: %0d precharges with old-row hits queued, %0d reopened at tRP", pre_hits, turns);
    if (turns < 10) fail("too few row turnarounds at the minimum tRP");
  endtask

  task automatic test_random(string name, cfg_timing_t timing, int cycles, int weak_per_mille = 0,
                             int cache_entries = CBC_MAX);
    cfg_sched_t s;
    int rows;
    int slots;
    int banks;
    s = sched_base;
    s.wr_high = 7'(QUEUE_DEPTH / 3);
    s.wr_low = 7'(QUEUE_DEPTH / 8);
    s.min_batch = 6'd4;
    s.age_cap = 12'd300;
    s.idle_min = 10'd4;
    s.idle_max = 10'd64;
    start_test(name, timing, s);
    if (weak_per_mille > 0) begin
      wk_window = 24'd2000;
      wk_urgent_slack = 24'd1200;
    end
    rd_credit_limit = 8;
    credit_stall_pct = 10;
    ret_extra_max = 4;
    retry_pct = 5;
    cbc_cap = cache_entries;
    ref_period = 150;
    run_init();
    enable_now();
    banks = NUM_BANKS;
    rows  = 2;
    slots = 8;
    for (int c = 0; c < cycles; c++) begin
      if (ins_fifo.size() < 4 && $urandom_range(0, 99) < 70) begin
        bit write;
        int bank;
        int row;
        int slot;
        write = $urandom_range(0, 99) < 40;
        bank  = $urandom_range(0, banks - 1);
        row   = $urandom_range(0, rows - 1) * 37;
        slot  = $urandom_range(0, slots - 1);
        if (write && $urandom_range(0, 99) < 20) want_words(bank, row, slot);
        else want(write, $urandom_range(0, 99) < 60, bank, row, slot);
      end
      if (scrub_fifo.size() == 0 && $urandom_range(0, 999) < 5) begin
        want_scrub($urandom_range(0, banks - 1), $urandom_range(0, rows - 1) * 37, $urandom_range(
                   0, slots - 1));
      end
      if ($urandom_range(0, 999) < weak_per_mille) begin
        want_weak($urandom_range(0, banks - 1), $urandom_range(0, 7) * 37);
      end
      @(posedge clk);
    end
    ref_period = 0;
    drain();
    drain_weak();
    $display("tb: %s %0d requests, %0d forwarded, %0d refresh grants", name, next_id, fwd_count,
             ref_grants);
    $display("tb: %s %0d fills, %0d write-backs, %0d retries, %0d merges, %0d blocked cycles",
             name, fill_count, wb_count, retry_count, merge_count, blocked_cycles);
    $display("tb: %s %0d attaches undone in the insert cycle, %0d in the cycle after", name,
             attach_undone, attach_undone_late);
    if (weak_per_mille > 0) begin
      $display("tb: %s weak rows %0d, grants urgent %0d high %0d normal %0d", name,
               weak_rows.size(), weak_urgent_grants, weak_high_grants, weak_idle_grants);
      if (weak_urgent_grants + weak_high_grants + weak_idle_grants == 0)
        fail("random run granted no weak-row request");
      if (weak_missed_events != 0) fail("deadline queue reported a missed deadline");
    end
    if (fwd_count == 0) fail("random run forwarded nothing");
    if (ref_grants == 0) fail("random run granted no refresh request");
    if (fill_count == 0 || wb_count == 0) fail("random run filled or wrote back no check burst");
    if (retry_count == 0 || merge_count == 0) fail("random run retried or merged no line");
  endtask

  // a fill leads its two data bursts; a hit on a valid line has none
  task automatic test_fill();
    int id;
    int fills_before;
    start_test("fill_sequence", TIMING_DEFAULT, sched_base);
    run_init();
    enable_now();
    for (int s = 0; s < 8; s++) want(0, 1, 3, 11, s);
    drain();
    if (fill_count != 2) fail($sformatf("%0d fills for two check groups", fill_count));
    foreach (col_log_check[k]) begin
      if (col_log_check[k]) begin
        if (k + 2 >= col_log_t.size() || col_log_id[k+1] != col_log_id[k] ||
            col_log_id[k+2] != col_log_id[k] || col_log_check[k+1] || col_log_check[k+2])
          fail("fill not followed by the two data bursts of its line");
        else if (col_log_t[k+2] - col_log_t[k] != 2)
          fail("fill and data bursts of a line not in consecutive cycles");
      end
    end

    // a write fills nothing and makes its own line valid, another line of the group still fills
    fills_before = fill_count;
    want(1, 1, 3, 11, 12);
    drain();
    id = next_id;
    want(0, 1, 3, 11, 12);
    want(0, 1, 3, 11, 13);
    drain();
    if (reqs[id].fwd) fail("read of a written line was forwarded after the write finished");
    if (fill_count != fills_before + 1)
      fail($sformatf("%0d fills for a written line and its neighbour", fill_count - fills_before));
  endtask

  // dirty groups are written back one burst each, and a write-back can share the insert cycle
  // with a host line: the writes run first, then the write-backs queue while host reads are
  // inserted into the stopped scheduler
  task automatic test_writeback();
    int guard;
    start_test("writeback", TIMING_DEFAULT, sched_base);
    wb_enable = 0;
    run_init();
    enable_now();
    for (int g = 0; g < 3; g++) begin
      for (int l = 0; l < 4; l++) want(1, 1, 2, 3, 4 * g + l);
    end
    wait_inserted();
    guard = 0;
    while (outstanding() > 0 && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    enable <= 1'b0;
    wb_enable = 1;
    for (int i = 0; i < int'(QUEUE_DEPTH) / 2; i++) want(0, 1, 4 + i % 3, 7, i % 28);
    wait_inserted();
    enable <= 1'b1;
    drain();
    $display("tb: writeback %0d write-backs, %0d inserted with a host line", wb_count,
             wb_with_host);
    if (wb_count != 3) fail($sformatf("%0d write-backs for three dirty groups", wb_count));
    if (wb_with_host == 0) fail("no write-back inserted in the cycle of a host line");
  endtask

  // two cache entries, both dirty: a read waits, blocked, and the write-backs go out
  // below the high watermark
  task automatic test_block();
    int guard;
    cfg_sched_t s;
    s = sched_base;
    s.wr_high = 7'd40;
    start_test("cache_block", TIMING_DEFAULT, s);
    cbc_cap   = 2;
    wb_enable = 0;
    run_init();
    enable_now();
    for (int l = 0; l < 8; l++) want(1, 1, 6, 2, l);
    wait_inserted();
    guard = 0;
    while (outstanding() > 0 && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (!cbc_busy()) fail("writes left no dirty cache entry");
    wb_enable  = 1;
    stall_only = 1;
    for (int l = 8; l < 20; l++) want(0, 1, 6, 2, l);
    for (int l = 0; l < 8; l++) want(0, 1, 6, 2, l);
    wait_inserted();
    guard = 0;
    while (outstanding() > 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    stall_only = 0;
    drain();
    $display("tb: cache_block %0d blocked cycles, %0d write-backs forced below the watermark",
             blocked_cycles, forced_wb);
    if (blocked_cycles == 0) fail("no read was blocked by a full cache");
    if (forced_wb == 0) fail("no write-back forced out while a read was blocked");
  endtask

  // a partial write reads, merges and writes; whole-word writes need no read
  task automatic test_rmw();
    int w1;
    int m;
    int r;
    int x;
    int y;
    col_op_e ops[$];
    int first_write;
    start_test("read_modify_write", TIMING_DEFAULT, sched_base);
    w1 = 0;
    m  = 1;
    r  = 2;
    x  = 3;
    y  = 4;
    want(1, 1, 4, 6, 3);
    want(1, 0, 4, 6, 3);
    want(0, 1, 4, 6, 3);
    want_words(4, 6, 4);
    want(0, 1, 4, 6, 4);
    wait_inserted();
    run_init();
    enable_now();
    drain();
    first_write = NONE;
    foreach (col_log_id[k]) begin
      if (col_log_id[k] == m && !col_log_check[k]) begin
        ops.push_back(col_log_op[k]);
        if (col_log_write[k] && first_write == NONE) first_write = col_log_t[k];
      end
    end
    if (ops.size() != 4 || ops[0] != COL_RD || ops[1] != COL_RD || ops[2] != COL_WR ||
        !(ops[3] inside {COL_WR, COL_WRA}))
      fail($sformatf("read-modify-write issued %p", ops));
    if (reqs[m].t_merge == NONE || first_write <= reqs[m].t_merge)
      fail("read-modify-write wrote before its merge");
    if (reqs[m].t_first <= reqs[w1].t_last) fail("read-modify-write overtook the older write");
    if (reqs[r].fwd || reqs[r].t_first <= reqs[m].t_last)
      fail("read did not wait for the read-modify-write");
    if (reqs[x].t_merge != NONE || reqs[y].fwd) fail("whole-word write read or forwarded");
    if (merge_count != 1) fail($sformatf("%0d merges for one read-modify-write", merge_count));
  endtask

  // every first decode fails once: the line is read again, with the retry flag
  task automatic test_retry();
    start_test("read_retry", TIMING_DEFAULT, sched_base);
    retry_pct = 100;
    run_init();
    enable_now();
    for (int i = 0; i < 12; i++) want(0, 1, 9 % NUM_BANKS, 5, i);
    want(1, 0, 9 % NUM_BANKS, 5, 20);
    want(1, 0, 9 % NUM_BANKS, 5, 21);
    drain();
    $display("tb: read_retry %0d retries, %0d fills", retry_count, fill_count);
    if (retry_count != 14) fail($sformatf("%0d retries for 14 device reads", retry_count));
    if (merge_count != 2) fail("retried read-modify-writes did not merge");
  endtask

  // a scrub line keeps its place among the host requests of its line
  task automatic test_scrub();
    int w1;
    int s1;
    int r1;
    int w2;
    start_test("scrub_order", TIMING_DEFAULT, sched_base);
    scrub_fix_pct = 100;
    want(1, 1, 7, 3, 9);
    wait_inserted();
    want_scrub(7, 3, 9);
    wait_inserted();
    want(0, 1, 7, 3, 9);
    want(1, 0, 7, 3, 9);
    wait_inserted();
    w1 = 0;
    s1 = 1;
    r1 = 2;
    w2 = 3;
    run_init();
    enable_now();
    want_scrub(7, 3, 10);
    want_scrub(7, 3, 11);
    drain();
    if (reqs[s1].kind != ENTRY_SCRUB) fail("scrub line not inserted between the host lines");
    if (reqs[s1].t_first <= reqs[w1].t_last) fail("scrub read before the older host write");
    if (reqs[s1].t_merge == NONE) fail("corrected scrub line not merged");
    if (reqs[r1].fwd || reqs[r1].t_first <= reqs[s1].t_last) fail("read overtook the scrub line");
    if (reqs[w2].t_first <= reqs[s1].t_last) fail("host write overtook the scrub line");

    // a clean scrub line writes nothing
    scrub_fix_pct = 0;
    want_scrub(7, 3, 12);
    want_scrub(7, 3, 13);
    drain();
    if (scrub_final_count != 2) fail("clean scrub lines not finished by their read");
  endtask

  // weak rows: idle ACT slots at normal priority
  task automatic test_weak_idle();
    start_test("weak_idle", TIMING_DEFAULT, sched_base);
    wk_window = 24'd4000;
    wk_urgent_slack = 24'd500;
    run_init();
    enable_now();
    for (int n = 0; n < 400; n++) begin
      want(0, 1, $urandom_range(0, NUM_BANKS / 2 - 1), $urandom_range(0, 3) * 11, $urandom_range(
           0, 27));
      if (n % 4 == 0) want_weak($urandom_range(0, NUM_BANKS - 1), 1000 + n);
      repeat (6) @(posedge clk);
    end
    drain();
    drain_weak();
    $display("tb: weak_idle grants urgent %0d high %0d normal %0d", weak_urgent_grants,
             weak_high_grants, weak_idle_grants);
    if (weak_idle_grants == 0) fail("no weak-row ACT at normal priority");
    if (weak_missed_events != 0) fail("deadline queue reported a missed deadline");
  endtask

  // DR-2, weak-row half: an urgent entry precharges a bank with queued hits, and host
  // activations of that bank wait
  task automatic test_weak_urgent();
    int t_pre;
    start_test("weak_urgent_hits", TIMING_DEFAULT, sched_base);
    wk_window = 24'd600;
    wk_urgent_slack = 24'd500;
    run_init();
    enable_now();
    for (int i = 0; i < 20; i++) want(0, 1, 0, 1, i % 28);
    wait_inserted();
    want_weak(0, 2);
    for (int i = 0; i < 300; i++) want(0, 1, 0, 1, (i + 20) % 28);
    wait_inserted();
    drain();
    drain_weak();
    t_pre = find_row(ROW_PRE, 0, weak_rows[0].t_push);
    $display("tb: urgent weak row served %0d cycles after its push, %0d PREs with hits queued",
             weak_rows[0].t_act - weak_rows[0].t_push, weak_pre_hits);
    if (weak_pre_hits == 0) fail("urgent weak-row PRE met no queued hits");
    if (weak_urgent_grants < 2) fail("urgent weak row not served by an urgent PRE and ACT");
    if (t_pre == NONE || weak_rows[0].t_act == NONE || t_pre > weak_rows[0].t_act)
      fail("no precharge ahead of the urgent weak-row ACT");
  endtask

  // more than half a queue of weak rows ranks above host misses
  task automatic test_weak_high();
    start_test("weak_high", TIMING_DEFAULT, sched_base);
    wk_window = 24'd30000;
    wk_urgent_slack = 24'd100;
    run_init();
    enable_now();
    for (int n = 0; n < 48; n++) want_weak($urandom_range(0, NUM_BANKS - 1), 2000 + n);
    for (int c = 0; c < 3000; c++) begin
      if (ins_fifo.size() < 4)
        want(0, 1, $urandom_range(0, NUM_BANKS - 1), $urandom_range(0, 500), $urandom_range(0, 27));
      @(posedge clk);
    end
    drain();
    drain_weak();
    $display("tb: weak_high grants urgent %0d high %0d normal %0d, peak %0d", weak_urgent_grants,
             weak_high_grants, weak_idle_grants, dlq_status.peak);
    if (weak_high_grants == 0) fail("no weak-row grant at the high level");
    if (weak_urgent_grants != 0) fail("weak rows turned urgent with ample slack");
  endtask

  // random 64-byte reads, bounded by tFAW, with a share of weak rows
  localparam int PERF_WARMUP = 2000;
  localparam int PERF_CYCLES = 60000;

  // The two simulators draw different numbers from $random with a seed, so the performance
  // stimulus comes from an xorshift of the testbench's own to give equal figures in both.
  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  task automatic perf_run(string name, int weak_per_million, output int reads);
    int unsigned host_seed;
    int unsigned weak_seed;
    int start;
    start_test(name, TIMING_DEFAULT, sched_base);
    wk_window = RET_DEFAULT.window;
    wk_urgent_slack = RET_DEFAULT.urgent;
    host_seed = 7;
    weak_seed = 11;
    run_init();
    enable_now();
    start = 0;
    for (int c = 0; c < PERF_WARMUP + PERF_CYCLES; c++) begin
      while (ins_fifo.size() < 4) begin
        int unsigned bank;
        int unsigned row;
        int unsigned slot;
        bank = xorshift(host_seed) % NUM_BANKS;
        row  = xorshift(host_seed) % (1 << ROW_BITS);
        slot = xorshift(host_seed) % DATA_SLOTS;
        want(0, 1, bank, row, slot);
      end
      if (xorshift(weak_seed) % 1000000 < weak_per_million) begin
        int unsigned bank;
        int unsigned row;
        bank = xorshift(weak_seed) % NUM_BANKS;
        row  = xorshift(weak_seed) % (1 << ROW_BITS);
        want_weak(bank, row);
      end
      if (c == PERF_WARMUP) start = col_log_t.size();
      @(posedge clk);
    end
    reads = (col_log_t.size() - start) / 2;
    $display("tb: %s %0d reads in %0d cycles, %0.1f %% of the tFAW bound, weak grants %0d/%0d/%0d",
             name, reads, PERF_CYCLES,
             100.0 * real'(reads) * real'(TIMING_DEFAULT.tfaw) / (4.0 * real'(PERF_CYCLES)),
             weak_urgent_grants, weak_high_grants, weak_idle_grants);
    $display("tb: %s %0d weak rows, stimulus state %08x %08x", name,
             weak_rows.size() + weak_wanted.size(), host_seed, weak_seed);
    drain();
    drain_weak();
    if (weak_missed_events != 0) fail($sformatf("%s: missed deadline events", name));
  endtask

  // frames per cycle at a weak fraction: three extra refreshes per nominal retention
  function automatic int weak_rate(real fraction);
    return int'(1.0e6 * 3.0 * fraction * real'(NUM_BANKS) * real'(1 << ROW_BITS) / 8192.0 /
                real'(TIMING_DEFAULT.trefi));
  endfunction

  task automatic test_weak_perf();
    int  base;
    int  one;
    int  ten;
    real loss_one;
    real loss_ten;
    if (NUM_BANKS != 16 || ROW_BITS != 14) begin
      $display("tb: weak-row bandwidth skipped, its budget applies to the default geometry only");
      return;
    end
    perf_run("perf_weak_0", 0, base);
    perf_run("perf_weak_1", weak_rate(0.01), one);
    perf_run("perf_weak_10", weak_rate(0.10), ten);
    loss_one = 100.0 * (1.0 - real'(one) / real'(base));
    loss_ten = 100.0 * (1.0 - real'(ten) / real'(base));
    $display("FIGURE weak_row_loss_1pct %0.2f %%", loss_one);
    $display("FIGURE weak_row_loss_10pct %0.2f %%", loss_ten);
    if (loss_one > 1.0) fail($sformatf("1 %% weak rows cost %0.2f %% of the bandwidth", loss_one));
    if (loss_ten > 4.0) fail($sformatf("10 %% weak rows cost %0.2f %% of the bandwidth", loss_ten));
  endtask

  // +ONLY=name runs one group of tests, for debugging
  function automatic bit selected(string name);
    string only;
    if (!$value$plusargs("ONLY=%s", only)) return 1;
    return only == name;
  endfunction

  initial begin
    cfg_timing_t tight;
    errors = 0;
    cycle = 0;
    next_id = 0;
    enable = 1'b0;
    init_valid = 1'b0;
    init_cmd = '0;
    ins_req = '0;
    cfg_timing = TIMING_DEFAULT;
    sched_base = SCHED_DEFAULT;
    cfg_sched = sched_base;
    rd_credit_limit = 64;
    credit_stall_pct = 0;
    ret_extra_max = 0;
    ref_period = 0;
    ref_bank_next = 0;
    wk_window = RET_DEFAULT.window;
    wk_urgent_slack = RET_DEFAULT.urgent;
    clear_books();

    // bank-group timing differs from the default profile
    tight = TIMING_DEFAULT;
    tight.tccd_l = 8'd2;
    tight.trrd_l = 8'd6;
    tight.trrd_s = 8'd3;
    tight.tfaw = 8'd24;
    tight.twtr = 8'd6;
    tight.trtp = 8'd4;
    tight.rl = 8'd10;
    tight.wl = 8'd4;
    tight.trtw = 8'd9;

    if (selected("stream_one_bank")) test_stream_one_bank();
    if (selected("stream_banks")) test_stream_banks();
    if (selected("watermark")) test_watermark();
    if (selected("page_close")) test_page_close();
    if (selected("dr2_starvation")) test_dr2_starvation();
    if (selected("forward")) test_forward();
    if (selected("fill")) test_fill();
    if (selected("writeback")) test_writeback();
    if (selected("block")) test_block();
    if (selected("rmw")) test_rmw();
    if (selected("retry")) test_retry();
    if (selected("scrub")) test_scrub();
    if (selected("row_turnaround")) test_row_turnaround();
    if (selected("random_default")) test_random("random_default", TIMING_DEFAULT, RANDOM_CYCLES);
    if (selected("random_small_cache"))
      test_random("random_small_cache", TIMING_DEFAULT, RANDOM_CYCLES / 2, 0, 3);
    if (selected("random_bank_groups")) test_random("random_bank_groups", tight, RANDOM_CYCLES);
    if (selected("weak_idle")) test_weak_idle();
    if (selected("weak_urgent")) test_weak_urgent();
    if (selected("weak_high")) test_weak_high();
    if (selected("random_weak")) test_random("random_weak", TIMING_DEFAULT, RANDOM_CYCLES, 20);
    if (selected("weak_perf")) test_weak_perf();

    // own rows in the test list
    if ($test$plusargs("ONLY=livelock")) test_livelock();

    errors += u_checker.errors;
    $display("tb: timing checker ran %0d checks", u_checker.checked);
    if (errors == 0) begin
      $display("tb: NUM_BANKS=%0d ROW_BITS=%0d QUEUE_DEPTH=%0d", NUM_BANKS, ROW_BITS, QUEUE_DEPTH);
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $error("tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
