`include "bhm_assert.svh"

module bhm_pc
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration
    input  cfg_timing_t                   cfg_timing_i,
    input  logic                          tim_commit_i,
    output logic                          tim_commit_done_o,
    input  cfg_refresh_t                  cfg_refresh_i,
    input  cfg_sched_t                    cfg_sched_i,
    input  logic         [           3:0] par_lat_i,
    input  logic         [           1:0] temp_shift_i,
    input  logic                          fallback_i,
    input  logic                          sched_enable_i,
    input  logic                          host_block_i,
    input  logic                          refresh_enable_i,
    input  logic                          self_refresh_i,
    input  cfg_ret_t                      cfg_ret_i,
    input  logic         [RET_TIME_W-1:0] dlq_soon_i,

    // initialization commands
    input  logic     init_cmd_valid_i,
    input  row_cmd_t init_cmd_i,
    output logic     init_cmd_ready_o,
    input  logic     init_par_clear_i,

    // weak rows from the retention unit
    input  logic      dlq_push_valid_i,
    input  weak_row_t dlq_push_row_i,
    output logic      dlq_push_ready_o,

    // line requests from the host port
    input  logic      ins_valid_i,
    input  line_req_t ins_req_i,
    output logic      ins_ready_o,

    // scrub lines from the walker
    input  logic     scrub_ins_valid_i,
    input  int_req_t scrub_ins_req_i,
    output logic     scrub_ins_ready_o,

    // write data buffer
    output logic                       wdb_rd_en_o,
    output logic [      WDB_IDX_W-1:0] wdb_rd_idx_o,
    output logic                       wdb_rd_half_o,
    input  logic [        BURST_W-1:0] wdb_rd_data_i,
    input  logic [    BURST_BYTES-1:0] wdb_rd_ben_i,
    input  logic [WORDS_PER_BURST-1:0] wdb_rd_poison_i,
    output logic                       wdb_free_valid_o,
    output logic [      WDB_IDX_W-1:0] wdb_free_idx_o,
    output logic                       wdb_scrub_free_valid_o,
    output logic [      WDB_IDX_W-1:0] wdb_scrub_free_idx_o,

    // read-modify-write merges
    output logic       merge_valid_o,
    output merge_req_t merge_req_o,
    input  logic       merge_ready_i,
    output logic       scrub_fixed_o,

    // decoded lines to the reorder buffer
    output logic      rob_line_valid_o,
    output rob_line_t rob_line_o,

    // PHY
    output row_cmd_t                   phy_row_cmd_o,
    output col_cmd_t                   phy_col_cmd_o,
    output logic     [    BURST_W-1:0] phy_wdata_o,
    output logic     [BURST_BYTES-1:0] phy_wben_o,
    input  logic     [    BURST_W-1:0] phy_rdata_i,
    input  logic                       phy_rvalid_i,
    input  logic                       phy_par_err_i,
    output logic                       phy_par_clear_o,
    input  logic                       dev_busy_i,

    // state for power management and updates
    output logic queue_empty_o,
    output logic host_empty_o,
    output logic ref_due_o,
    output logic ref_urgent_o,
    output logic banks_closed_o,
    output logic port_idle_o,
    output logic recovering_o,
    output logic dlq_empty_o,
    output logic dlq_soon_o,

    // status
    output ref_status_t ref_status_o,
    output pc_stats_t   stats_o,
    input  logic        cbc_flush_i,
    output logic        cbc_busy_o,
    input  logic        cbc_clear_i,
    output cbc_stats_t  cbc_stats_o,
    output dlq_status_t dlq_status_o,
    output logic        dlq_missed_o,
    output logic        par_err_event_o,
    output logic        busy_timeout_event_o,
    output logic        ecc_event_valid_o,
    output ecc_event_t  ecc_event_o
);

  // Commands from the scheduler's register, a cycle after their choice. The refresh engine
  // and the queue's entries follow the scheduler's own commands, so a replayed REF is not
  // counted twice and a replayed burst does not advance its entry. The tracker, the port and
  // the queue's row hits see every command.
  row_cmd_t   row_cmd;
  col_issue_t col_issue;
  col_cmd_t   col_cmd;
  row_cmd_t   sched_row_cmd;
  col_issue_t sched_col_issue;

  // recovery and replay commands from the PHY port, into the scheduler's register
  logic       replay_active;
  row_cmd_t   replay_row_cmd;
  col_issue_t replay_col_issue;

  assign col_cmd = '{op: col_issue.op, bank: col_issue.bank, col: col_issue.col, par: 1'b0};

  // tracker readiness
  cfg_timing_t                               cfg_timing_active;
  logic        [NUM_BANKS-1:0]               bank_open;
  logic        [NUM_BANKS-1:0][ROW_BITS-1:0] open_row;
  logic        [NUM_BANKS-1:0]               act_ok;
  logic        [NUM_BANKS-1:0]               act_bank_ok;
  logic        [NUM_BANKS-1:0]               bank_idle;
  logic                                      dlq_empty;
  logic        [NUM_BANKS-1:0]               pre_ok;
  logic        [NUM_BANKS-1:0]               rd_ok;
  logic        [NUM_BANKS-1:0]               wr_ok;
  logic        [NUM_BANKS-1:0]               refpb_ok;
  logic                                      prea_ok;
  logic                                      ref_ok;
  logic                                      mrs_ok;
  logic                                      pde_ok;
  logic                                      pdx_ok;
  logic                                      sre_ok;
  logic                                      srx_ok;
  logic                                      ref_busy;
  logic        [NUM_BANKS-1:0]               refpb_busy;
  logic                                      busy_ext_valid;
  logic        [         15:0]               busy_ext_cycles;
  logic                                      busy_timeout;

  // queue summaries for refresh steering
  logic        [NUM_BANKS-1:0]               queued_hits;
  logic        [NUM_BANKS-1:0]               queued_any;

  // refresh requests for the row slot
  logic                                      ref_req_valid;
  row_cmd_t                                  ref_req_cmd;
  logic                                      ref_req_urgent;
  logic                                      ref_req_gnt;
  logic        [NUM_BANKS-1:0]               ref_hold;
  logic                                      ref_engine_urgent;

  // weak-row requests for the row slot
  logic                                      wk_req_valid;
  row_cmd_t                                  wk_req_cmd;
  logic                                      wk_req_urgent;
  logic                                      wk_req_high;
  logic                                      wk_req_gnt;

  // recovery and acknowledgement from the PHY port
  logic                                      port_hold;
  row_cmd_t                                  ack_row_cmd;

  // read return and credits
  logic                                      rd_credit_ok;
  logic                                      fwd_credit_ok;
  logic                                      rd_done_valid;
  logic        [   QIDX_W-1:0]               rd_done_qidx;
  rd_result_e                                rd_done_result;

  // check-burst cache lookup, write-backs and the port's cache traffic
  localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES;

  logic       [            NUM_ENTRIES-1:0]                              chk_hit;
  logic       [            NUM_ENTRIES-1:0]                              chk_fill;
  logic       [            NUM_ENTRIES-1:0]                              chk_block;
  logic       [            NUM_ENTRIES-1:0][              CBC_IDX_W-1:0] chk_idx;
  logic                                                                  cbc_stall;
  logic                                                                  wb_valid;
  int_req_t                                                              wb_req;
  logic                                                                  wb_ready;
  logic                                                                  cbc_wb_rd_en;
  logic       [              CBC_IDX_W-1:0]                              cbc_wb_rd_idx;
  logic       [                BURST_W-1:0]                              cbc_wb_rd_data;
  logic       [            BURST_BYTES-1:0]                              cbc_wb_rd_ben;
  logic                                                                  cbc_wb_ack_valid;
  logic       [              CBC_IDX_W-1:0]                              cbc_wb_ack_idx;
  logic                                                                  cbc_dep_valid;
  logic       [              CBC_IDX_W-1:0]                              cbc_dep_idx;
  logic       [                        4:0]                              cbc_dep_pos;
  logic       [        WORDS_PER_BURST-1:0]                              cbc_dep_word;
  logic       [        WORDS_PER_BURST-1:0][                CHECK_W-1:0] cbc_dep_check;
  logic                                                                  cbc_dep_unpin;
  logic                                                                  cbc_fill_valid;
  logic       [              CBC_IDX_W-1:0]                              cbc_fill_idx;
  logic       [                BURST_W-1:0]                              cbc_fill_data;
  logic       [              CBC_IDX_W-1:0]                              cbc_look_idx;
  logic       [                        4:0]                              cbc_look_pos;
  logic       [        WORDS_PER_BURST-1:0][                CHECK_W-1:0] cbc_look_check;
  logic                                                                  cbc_unpin_valid;
  logic       [              CBC_IDX_W-1:0]                              cbc_unpin_idx;
  logic                                                                  cbc_inval_valid;
  logic       [              CBC_IDX_W-1:0]                              cbc_inval_idx;
  logic       [                        4:0]                              cbc_inval_pos;

  // internal insert port, the cache's write-backs ahead of scrub lines
  logic                                                                  int_valid;
  int_req_t                                                              int_req;
  logic                                                                  int_ready;
  logic                                                                  merge_done;
  logic                                                                  sched_cont_pending;

  // queue to scheduler, stage 1 state
  logic       [QUEUE_DEPTH+INT_ENTRIES-1:0]                              txq_valid;
  txq_entry_t [QUEUE_DEPTH+INT_ENTRIES-1:0]                              txq_entries;
  logic       [QUEUE_DEPTH+INT_ENTRIES-1:0][QUEUE_DEPTH+INT_ENTRIES-1:0] txq_older;
  logic       [QUEUE_DEPTH+INT_ENTRIES-1:0]                              txq_head;
  logic       [                 QIDX_W-1:0]                              txq_wr_pending;
  logic                                                                  txq_ins_valid;
  logic       [             MAX_BANK_W-1:0]                              txq_ins_bank;
  logic       [              MAX_ROW_W-1:0]                              txq_ins_row;
  logic                                                                  txq_ins_conflict;
  logic       [QUEUE_DEPTH+INT_ENTRIES-1:0]                              txq_issue;
  logic                                                                  txq_ins_fire;
  logic       [                 QIDX_W-1:0]                              txq_ins_slot;
  logic                                                                  txq_int_fire;
  logic       [                 QIDX_W-1:0]                              txq_int_slot;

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
      .row_cmd_i           (row_cmd),
      .col_issue_i         (sched_col_issue),
      .auto_col_i          (col_issue),
      .issue_entry_i       (txq_issue),
      .bank_open_i         (bank_open),
      .open_row_i          (open_row),
      .rd_done_valid_i     (rd_done_valid),
      .rd_done_qidx_i      (rd_done_qidx),
      .rd_done_result_i    (rd_done_result),
      .int_valid_i         (int_valid),
      .int_req_i           (int_req),
      .int_ready_o         (int_ready),
      .merge_done_valid_i  (merge_done),
      .merge_done_qidx_i   (merge_req_o.qidx),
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
      .ins_event_conflict_o(txq_ins_conflict),
      .ins_fire_o          (txq_ins_fire),
      .ins_slot_o          (txq_ins_slot),
      .int_fire_o          (txq_int_fire),
      .int_slot_o          (txq_int_slot)
  );

  // the commands of the scheduler's register decoded for the tracker's masks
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
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (sched_enable_i),
      .hold_i              (port_hold),
      .host_block_i        (host_block_i),
      .cfg_sched_i         (cfg_sched_i),
      .valid_i             (txq_valid),
      .entries_i           (txq_entries),
      .older_i             (txq_older),
      .head_i              (txq_head),
      .wr_pending_i        (txq_wr_pending),
      .ins_event_valid_i   (txq_ins_valid),
      .ins_event_bank_i    (txq_ins_bank),
      .ins_event_row_i     (txq_ins_row),
      .ins_event_conflict_i(txq_ins_conflict),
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
      .init_cmd_valid_i    (init_cmd_valid_i),
      .init_cmd_i          (init_cmd_i),
      .init_cmd_ready_o    (init_cmd_ready_o),
      .replay_active_i     (replay_active),
      .replay_row_cmd_i    (replay_row_cmd),
      .replay_col_issue_i  (replay_col_issue),
      .ref_req_valid_i     (ref_req_valid),
      .ref_req_cmd_i       (ref_req_cmd),
      .ref_req_urgent_i    (ref_req_urgent),
      .ref_req_gnt_o       (ref_req_gnt),
      .ref_hold_i          (ref_hold),
      .wk_req_valid_i      (wk_req_valid),
      .wk_req_cmd_i        (wk_req_cmd),
      .wk_req_urgent_i     (wk_req_urgent),
      .wk_req_high_i       (wk_req_high),
      .wk_req_gnt_o        (wk_req_gnt),
      .rd_credit_ok_i      (rd_credit_ok),
      .fwd_credit_ok_i     (fwd_credit_ok),
      .chk_hit_i           (chk_hit),
      .chk_fill_i          (chk_fill),
      .chk_block_i         (chk_block),
      .chk_idx_i           (chk_idx),
      .cbc_stall_i         (cbc_stall),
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
      .own_row_cmd_o       (sched_row_cmd),
      .own_col_issue_o     (sched_col_issue),
      .issue_entry_o       (txq_issue),
      .cont_pending_o      (sched_cont_pending)
  );

  bhm_cbc #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_cbc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (txq_valid),
      .entries_i     (txq_entries),
      .ins_valid_i   ({txq_int_fire, txq_ins_fire}),
      .ins_idx_i     ({txq_int_slot, txq_ins_slot}),
      .ins_bank_i    ({int_req.bank, ins_req_i.bank}),
      .ins_row_i     ({int_req.row, ins_req_i.row}),
      .ins_slot_i    ({int_req.slot, ins_req_i.slot}),
      .hit_o         (chk_hit),
      .fill_o        (chk_fill),
      .block_o       (chk_block),
      .idx_o         (chk_idx),
      .stall_o       (cbc_stall),
      .pick_i        (sched_col_issue),
      .wb_valid_o    (wb_valid),
      .wb_req_o      (wb_req),
      .wb_ready_i    (wb_ready),
      .wb_rd_en_i    (cbc_wb_rd_en),
      .wb_rd_idx_i   (cbc_wb_rd_idx),
      .wb_rd_data_o  (cbc_wb_rd_data),
      .wb_rd_ben_o   (cbc_wb_rd_ben),
      .wb_ack_valid_i(cbc_wb_ack_valid),
      .wb_ack_idx_i  (cbc_wb_ack_idx),
      .dep_valid_i   (cbc_dep_valid),
      .dep_idx_i     (cbc_dep_idx),
      .dep_pos_i     (cbc_dep_pos),
      .dep_word_i    (cbc_dep_word),
      .dep_check_i   (cbc_dep_check),
      .dep_unpin_i   (cbc_dep_unpin),
      .fill_valid_i  (cbc_fill_valid),
      .fill_idx_i    (cbc_fill_idx),
      .fill_data_i   (cbc_fill_data),
      .look_idx_i    (cbc_look_idx),
      .look_pos_i    (cbc_look_pos),
      .look_check_o  (cbc_look_check),
      .unpin_valid_i (cbc_unpin_valid),
      .unpin_idx_i   (cbc_unpin_idx),
      .inval_valid_i (cbc_inval_valid),
      .inval_idx_i   (cbc_inval_idx),
      .inval_pos_i   (cbc_inval_pos),
      .flush_i       (cbc_flush_i),
      .flush_busy_o  (cbc_busy_o),
      .stats_clear_i (cbc_clear_i),
      .stats_o       (cbc_stats_o)
  );

  assign int_valid         = wb_valid || scrub_ins_valid_i;
  assign int_req           = wb_valid ? wb_req : scrub_ins_req_i;
  assign wb_ready          = wb_valid && int_ready;
  assign scrub_ins_ready_o = !wb_valid && int_ready;

  // a merge taken by the write buffer starts the entry's write phase
  assign merge_done        = merge_valid_o && merge_ready_i;
  assign scrub_fixed_o     = merge_done && merge_req_o.scrub;

  bhm_timing #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_timing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_timing_active),
      .busy_limit_i     (cfg_refresh_i.busy_limit),
      .dev_busy_i       (dev_busy_i),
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
      .bank_idle_o      (bank_idle),
      .act_bank_ok_o    (act_bank_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .refpb_ok_o       (refpb_ok),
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

  // The enable is the sticky end of initialization. It is registered here, so the refresh
  // engine starts a cycle later, to keep the port off the path into the command register.
  logic refresh_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) refresh_enable_q <= 1'b0;
    else refresh_enable_q <= refresh_enable_i;
  end

  // host requests held back for an update drain do not keep owed refreshes waiting
  logic [NUM_BANKS-1:0] refresh_hits;
  logic [NUM_BANKS-1:0] refresh_any;

  assign refresh_hits = host_block_i ? '0 : queued_hits;
  assign refresh_any  = host_block_i ? '0 : queued_any;

  bhm_refresh #(
      .NUM_BANKS(NUM_BANKS)
  ) u_refresh (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (refresh_enable_q),
      .cfg_i            (cfg_refresh_i),
      .cfg_timing_i     (cfg_timing_i),
      .tim_commit_i     (tim_commit_i),
      .tim_commit_done_o(tim_commit_done_o),
      .cfg_timing_o     (cfg_timing_active),
      .temp_shift_i     (temp_shift_i),
      .fallback_i       (fallback_i),
      .self_refresh_i   (self_refresh_i),
      .bank_open_i      (bank_open),
      .pre_ok_i         (pre_ok),
      .refpb_ok_i       (refpb_ok),
      .bank_idle_i      (bank_idle),
      .prea_ok_i        (prea_ok),
      .ref_ok_i         (ref_ok),
      .ref_busy_i       (ref_busy),
      .refpb_busy_i     (refpb_busy),
      .queued_hits_i    (refresh_hits),
      .queued_any_i     (refresh_any),
      .weak_pending_i   (!dlq_empty),
      .row_cmd_i        (sched_row_cmd),
      .req_valid_o      (ref_req_valid),
      .req_cmd_o        (ref_req_cmd),
      .req_urgent_o     (ref_req_urgent),
      .req_gnt_i        (ref_req_gnt),
      .hold_o           (ref_hold),
      .busy_ext_valid_i (busy_ext_valid),
      .busy_ext_cycles_i(busy_ext_cycles),
      .busy_timeout_i   (busy_timeout),
      .parity_recovery_i(recovering_o),
      .urgent_o         (ref_engine_urgent),
      .status_o         (ref_status_o)
  );

  assign busy_timeout_event_o = busy_timeout;

  // banks in or waiting for a per-bank refresh
  logic [NUM_BANKS-1:0] dlq_bank_busy;

  assign dlq_bank_busy = refpb_busy | ref_hold;

  bhm_dlq #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_dlq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .window_i     (cfg_ret_i.window),
      .urgent_i     (cfg_ret_i.urgent),
      .soon_i       (dlq_soon_i),
      .push_valid_i (dlq_push_valid_i),
      .push_row_i   (dlq_push_row_i),
      .push_ready_o (dlq_push_ready_o),
      .bank_open_i  (bank_open),
      .open_row_i   (open_row),
      .bank_busy_i  (dlq_bank_busy),
      .bank_ready_i (act_bank_ok),
      .ack_row_cmd_i(ack_row_cmd),
      .req_valid_o  (wk_req_valid),
      .req_cmd_o    (wk_req_cmd),
      .req_urgent_o (wk_req_urgent),
      .req_high_o   (wk_req_high),
      .req_gnt_i    (wk_req_gnt),
      .empty_o      (dlq_empty),
      .soon_o       (dlq_soon_o),
      .missed_o     (dlq_missed_o),
      .status_o     (dlq_status_o)
  );


  logic unused_cfg;
  assign unused_cfg = ^{cfg_ret_i.mode, cfg_ret_i.exit_sweeps, cfg_ret_i.slot_period,
                        cfg_ret_i.sweep_intervals, cfg_ret_i.table_len};

  assign dlq_empty_o = dlq_empty;
  assign queue_empty_o = txq_valid == '0;
  assign host_empty_o = txq_valid[QUEUE_DEPTH-1:0] == '0;

  // refresh state for the power unit
  logic ref_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ref_urgent_q <= 1'b0;
    else ref_urgent_q <= ref_req_urgent;
  end

  // A refresh is due while any is owed, and while refresh is urgent with nothing owed, but not
  // for a pull-in. The urgency is taken from the engine and not from its request, because the
  // tracker refuses every refresh in power-down and during tRFC, and the request is then
  // invalid exactly when the channel has to leave or stay out of power-down.
  assign ref_due_o = (ref_status_o.owed != '0) || ref_engine_urgent;
  assign ref_urgent_o = ref_urgent_q;

  assign banks_closed_o = bank_open == '0;

  logic port_pipe_idle;

  assign port_idle_o = port_pipe_idle && !sched_cont_pending;

  // the queue's hit bits lag the row command by a cycle
  `BHM_ASSERT(RowHitLagTiming, cfg_timing_active.trcd >= 8'd2 && cfg_timing_active.trp >= 8'd2)

  bhm_phy_port #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_phy_port (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .par_lat_i             (par_lat_i),
      .wl_i                  (cfg_timing_active.wl),
      .row_cmd_i             (row_cmd),
      .col_issue_i           (col_issue),
      .act_ok_i              (act_ok),
      .pre_ok_i              (pre_ok),
      .rd_ok_i               (rd_ok),
      .wr_ok_i               (wr_ok),
      .refpb_ok_i            (refpb_ok),
      .prea_ok_i             (prea_ok),
      .ref_ok_i              (ref_ok),
      .mrs_ok_i              (mrs_ok),
      .pde_ok_i              (pde_ok),
      .pdx_ok_i              (pdx_ok),
      .sre_ok_i              (sre_ok),
      .srx_ok_i              (srx_ok),
      .replay_active_o       (replay_active),
      .replay_row_cmd_o      (replay_row_cmd),
      .replay_col_issue_o    (replay_col_issue),
      .wdb_rd_en_o           (wdb_rd_en_o),
      .wdb_rd_idx_o          (wdb_rd_idx_o),
      .wdb_rd_half_o         (wdb_rd_half_o),
      .wdb_rd_data_i         (wdb_rd_data_i),
      .wdb_rd_ben_i          (wdb_rd_ben_i),
      .wdb_rd_poison_i       (wdb_rd_poison_i),
      .wdb_free_valid_o      (wdb_free_valid_o),
      .wdb_free_idx_o        (wdb_free_idx_o),
      .wdb_scrub_free_valid_o(wdb_scrub_free_valid_o),
      .wdb_scrub_free_idx_o  (wdb_scrub_free_idx_o),
      .cbc_wb_rd_en_o        (cbc_wb_rd_en),
      .cbc_wb_rd_idx_o       (cbc_wb_rd_idx),
      .cbc_wb_rd_data_i      (cbc_wb_rd_data),
      .cbc_wb_rd_ben_i       (cbc_wb_rd_ben),
      .cbc_wb_ack_valid_o    (cbc_wb_ack_valid),
      .cbc_wb_ack_idx_o      (cbc_wb_ack_idx),
      .cbc_dep_valid_o       (cbc_dep_valid),
      .cbc_dep_idx_o         (cbc_dep_idx),
      .cbc_dep_pos_o         (cbc_dep_pos),
      .cbc_dep_word_o        (cbc_dep_word),
      .cbc_dep_check_o       (cbc_dep_check),
      .cbc_dep_unpin_o       (cbc_dep_unpin),
      .cbc_fill_valid_o      (cbc_fill_valid),
      .cbc_fill_idx_o        (cbc_fill_idx),
      .cbc_fill_data_o       (cbc_fill_data),
      .cbc_look_idx_o        (cbc_look_idx),
      .cbc_look_pos_o        (cbc_look_pos),
      .cbc_look_check_i      (cbc_look_check),
      .cbc_unpin_valid_o     (cbc_unpin_valid),
      .cbc_unpin_idx_o       (cbc_unpin_idx),
      .cbc_inval_valid_o     (cbc_inval_valid),
      .cbc_inval_idx_o       (cbc_inval_idx),
      .cbc_inval_pos_o       (cbc_inval_pos),
      .merge_valid_o         (merge_valid_o),
      .merge_req_o           (merge_req_o),
      .merge_ready_i         (merge_ready_i),
      .ecc_event_valid_o     (ecc_event_valid_o),
      .ecc_event_o           (ecc_event_o),
      .rd_credit_ok_o        (rd_credit_ok),
      .fwd_credit_ok_o       (fwd_credit_ok),
      .rd_done_valid_o       (rd_done_valid),
      .rd_done_qidx_o        (rd_done_qidx),
      .rd_done_result_o      (rd_done_result),
      .rob_line_valid_o      (rob_line_valid_o),
      .rob_line_o            (rob_line_o),
      .phy_row_cmd_o         (phy_row_cmd_o),
      .phy_col_cmd_o         (phy_col_cmd_o),
      .phy_wdata_o           (phy_wdata_o),
      .phy_wben_o            (phy_wben_o),
      .phy_rdata_i           (phy_rdata_i),
      .phy_rvalid_i          (phy_rvalid_i),
      .phy_par_err_i         (phy_par_err_i),
      .par_clear_i           (init_par_clear_i),
      .phy_par_clear_o       (phy_par_clear_o),
      .hold_o                (port_hold),
      .recovering_o          (recovering_o),
      .ack_row_cmd_o         (ack_row_cmd),
      .idle_o                (port_pipe_idle),
      .par_err_event_o       (par_err_event_o),
      .stats_o               (stats_o)
  );

endmodule
