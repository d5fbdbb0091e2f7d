`include "bhm_assert.svh"

module bhm_phy_port
  import bhm_pkg::*;
  import bhm_ecc_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [3:0] par_lat_i,
    input logic [7:0] wl_i,

    // launch stage, the scheduler's command register
    input row_cmd_t   row_cmd_i,
    input col_issue_t col_issue_i,

    // tracker readiness for recovery and replay
    input logic [NUM_BANKS-1:0] act_ok_i,
    input logic [NUM_BANKS-1:0] pre_ok_i,
    input logic [NUM_BANKS-1:0] rd_ok_i,
    input logic [NUM_BANKS-1:0] wr_ok_i,
    input logic [NUM_BANKS-1:0] refpb_ok_i,
    input logic                 prea_ok_i,
    input logic                 ref_ok_i,
    input logic                 mrs_ok_i,
    input logic                 pde_ok_i,
    input logic                 pdx_ok_i,
    input logic                 sre_ok_i,
    input logic                 srx_ok_i,

    // recovery and replay commands, chosen in place of the scheduler's
    output logic       replay_active_o,
    output row_cmd_t   replay_row_cmd_o,
    output col_issue_t replay_col_issue_o,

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

    // check-burst cache
    output logic                                    cbc_wb_rd_en_o,
    output logic [      CBC_IDX_W-1:0]              cbc_wb_rd_idx_o,
    input  logic [        BURST_W-1:0]              cbc_wb_rd_data_i,
    input  logic [    BURST_BYTES-1:0]              cbc_wb_rd_ben_i,
    output logic                                    cbc_wb_ack_valid_o,
    output logic [      CBC_IDX_W-1:0]              cbc_wb_ack_idx_o,
    output logic                                    cbc_dep_valid_o,
    output logic [      CBC_IDX_W-1:0]              cbc_dep_idx_o,
    output logic [                4:0]              cbc_dep_pos_o,
    output logic [WORDS_PER_BURST-1:0]              cbc_dep_word_o,
    output logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] cbc_dep_check_o,
    output logic                                    cbc_dep_unpin_o,
    output logic                                    cbc_fill_valid_o,
    output logic [      CBC_IDX_W-1:0]              cbc_fill_idx_o,
    output logic [        BURST_W-1:0]              cbc_fill_data_o,
    output logic [      CBC_IDX_W-1:0]              cbc_look_idx_o,
    output logic [                4:0]              cbc_look_pos_o,
    input  logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] cbc_look_check_i,
    output logic                                    cbc_unpin_valid_o,
    output logic [      CBC_IDX_W-1:0]              cbc_unpin_idx_o,
    output logic                                    cbc_inval_valid_o,
    output logic [      CBC_IDX_W-1:0]              cbc_inval_idx_o,
    output logic [                4:0]              cbc_inval_pos_o,

    // read return
    output logic                    rd_credit_ok_o,
    output logic                    fwd_credit_ok_o,
    output logic                    rd_done_valid_o,
    output logic       [QIDX_W-1:0] rd_done_qidx_o,
    output rd_result_e              rd_done_result_o,
    output logic                    rob_line_valid_o,
    output rob_line_t               rob_line_o,

    // merges towards the write buffer, and decode events
    output logic       merge_valid_o,
    output merge_req_t merge_req_o,
    input  logic       merge_ready_i,
    output logic       ecc_event_valid_o,
    output ecc_event_t ecc_event_o,

    // PHY
    output row_cmd_t                   phy_row_cmd_o,
    output col_cmd_t                   phy_col_cmd_o,
    output logic     [    BURST_W-1:0] phy_wdata_o,
    output logic     [BURST_BYTES-1:0] phy_wben_o,
    input  logic     [    BURST_W-1:0] phy_rdata_i,
    input  logic                       phy_rvalid_i,
    input  logic                       phy_par_err_i,
    input  logic                       par_clear_i,
    output logic                       phy_par_clear_o,

    // recovery and acknowledgement
    output logic     hold_o,
    output logic     recovering_o,
    output row_cmd_t ack_row_cmd_o,
    output logic     idle_o,

    // status
    output logic      par_err_event_o,
    output pc_stats_t stats_o
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned PAR_COUNT_W = 16;
  localparam int unsigned SKIP_W = 5;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned MERGE_DEPTH = 2;

  function automatic logic is_write(col_op_e op);
    return (op == COL_WR) || (op == COL_WRA);
  endfunction

  function automatic logic is_device_read(col_op_e op);
    return (op == COL_RD) || (op == COL_RDA);
  endfunction

  // every word of a data write burst has all of its byte enables or none
  function automatic logic whole_words(logic [BURST_BYTES-1:0] ben);
    logic whole;
    whole = 1'b1;
    for (int unsigned w = 0; w < WORDS_PER_BURST; w++) begin
      whole &= (ben[WORD_BYTES*w+:WORD_BYTES] == '0) || (&ben[WORD_BYTES*w+:WORD_BYTES]);
    end
    return whole;
  endfunction

  function automatic logic is_row_cmd(row_op_e op);
    return (op != ROW_NOP) && (op <= ROW_SRX);
  endfunction

  // source of the command chosen this cycle
  logic replay_issue;
  logic replay_active_next;
  logic replay_issue_replay;
  logic choice_replay;
  logic choice_recovery;

  assign choice_replay   = replay_issue_replay;
  assign choice_recovery = replay_issue && !replay_issue_replay;

  // Launch stage. The scheduler's register holds the choice, which keeps the RAM address off
  // the pick path, and the source of a replay or recovery command is registered beside it.
  row_cmd_t   row_launch;
  col_issue_t col_launch;
  logic       launch_replay_q;
  logic       launch_recovery_q;

  assign row_launch = row_cmd_i;
  assign col_launch = col_issue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_replay_q   <= 1'b0;
      launch_recovery_q <= 1'b0;
    end else begin
      launch_replay_q   <= choice_replay;
      launch_recovery_q <= choice_recovery;
    end
  end

  logic launch_fwd;
  logic launch_device_read;

  assign launch_fwd         = (col_launch.op == COL_FWD);
  assign launch_device_read = is_device_read(col_launch.op);

  // Write-buffer read, for replayed writes too: a slot is held until its last
  // burst is acknowledged. A write-back reads its check burst from the cache.
  logic launch_writeback;

  assign launch_writeback = is_write(col_launch.op) && col_launch.check;
  assign wdb_rd_en_o      = (is_write(col_launch.op) && !col_launch.check) || launch_fwd;
  assign wdb_rd_idx_o     = col_launch.wdb_idx;
  assign wdb_rd_half_o    = col_launch.half;
  assign cbc_wb_rd_en_o   = launch_writeback;
  assign cbc_wb_rd_idx_o  = col_launch.cidx;

  // alignment stage, level with the write buffer data
  row_cmd_t   row_align_q;
  col_issue_t col_align_q;
  logic       align_replay_q;
  logic       align_recovery_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_align_q      <= '0;
      col_align_q      <= '0;
      align_replay_q   <= 1'b0;
      align_recovery_q <= 1'b0;
    end else begin
      row_align_q      <= row_launch;
      col_align_q      <= col_launch;
      align_replay_q   <= launch_replay_q;
      align_recovery_q <= launch_recovery_q;
    end
  end

  logic align_write;
  logic align_device_read;
  logic align_fwd;

  assign align_write       = is_write(col_align_q.op);
  assign align_device_read = is_device_read(col_align_q.op);
  assign align_fwd         = (col_align_q.op == COL_FWD);

  // Bytes without an enable were never written into the buffer, so they go
  // out as zero.
  logic                   align_writeback;
  logic                   align_data_write;
  logic [    BURST_W-1:0] align_data;
  logic [BURST_BYTES-1:0] align_ben;
  logic [    BURST_W-1:0] align_byte_mask;

  assign align_writeback  = align_write && col_align_q.check;
  assign align_data_write = align_write && !col_align_q.check;
  assign align_data       = align_writeback ? cbc_wb_rd_data_i : wdb_rd_data_i;
  assign align_ben        = align_writeback ? cbc_wb_rd_ben_i : wdb_rd_ben_i;

  always_comb begin
    for (int i = 0; i < BURST_BYTES; i++) align_byte_mask[i*8+:8] = {8{align_ben[i]}};
  end

  // Check bytes of the words a data write carries, poisoned where the merge
  // found the old word uncorrectable. Words not written carry zero, because
  // the buffer never wrote their bytes.
  logic [WORDS_PER_BURST-1:0]              align_word;
  logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] align_check;

  always_comb begin
    for (int unsigned w = 0; w < WORDS_PER_BURST; w++) begin
      align_word[w] = &wdb_rd_ben_i[WORD_BYTES*w+:WORD_BYTES];
      align_check[w] = ecc_check(wdb_rd_data_i[WORD_W*w+:WORD_W]) ^
          (wdb_rd_poison_i[w] ? CHECK_POISON : '0);
      if (!align_word[w]) align_check[w] = '0;
    end
  end

  // output records
  row_cmd_t row_out_d;
  col_cmd_t col_out_d;

  always_comb begin
    row_out_d = '0;
    if (is_row_cmd(row_align_q.op)) begin
      row_out_d     = row_align_q;
      row_out_d.par = row_parity(row_align_q);
    end
  end

  always_comb begin
    col_out_d = '0;
    if (align_write || align_device_read) begin
      col_out_d.op   = col_align_q.op;
      col_out_d.bank = col_align_q.bank;
      col_out_d.col  = col_align_q.col;
      col_out_d.par  = col_parity(col_out_d);
    end
  end

  // pin stage, with the full column choice kept for the replay buffer
  col_issue_t col_pin_q;
  logic       pin_entry_q;
  logic       pin_replay_q;
  logic       pin_recovery_q;
  logic       align_any;

  assign align_any = (row_align_q.op != ROW_NOP) || (col_align_q.op != COL_NOP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_row_cmd_o  <= '0;
      phy_col_cmd_o  <= '0;
      phy_wdata_o    <= '0;
      phy_wben_o     <= '0;
      col_pin_q      <= '0;
      pin_entry_q    <= 1'b0;
      pin_replay_q   <= 1'b0;
      pin_recovery_q <= 1'b0;
    end else begin
      phy_row_cmd_o  <= row_out_d;
      phy_col_cmd_o  <= col_out_d;
      phy_wdata_o    <= align_write ? (align_data & align_byte_mask) : '0;
      phy_wben_o     <= align_write ? align_ben : '0;
      col_pin_q      <= col_align_q;
      pin_entry_q    <= align_any && !align_replay_q && !align_recovery_q;
      pin_replay_q   <= align_replay_q;
      pin_recovery_q <= align_recovery_q;
    end
  end

  // The check bytes are deposited in the cycle the write is on the pins, which
  // keeps the encoder off the cache's write path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbc_dep_valid_o <= 1'b0;
      cbc_dep_idx_o   <= '0;
      cbc_dep_pos_o   <= '0;
      cbc_dep_word_o  <= '0;
      cbc_dep_check_o <= '0;
      cbc_dep_unpin_o <= 1'b0;
    end else begin
      cbc_dep_valid_o <= align_data_write;
      cbc_dep_unpin_o <= align_data_write && col_align_q.last && !align_replay_q;
      if (align_data_write) begin
        cbc_dep_idx_o   <= col_align_q.cidx;
        cbc_dep_pos_o   <= {col_align_q.col[2:1], col_align_q.half, 2'b00};
        cbc_dep_word_o  <= align_word;
        cbc_dep_check_o <= align_check;
      end
    end
  end

  // parity status and clear
  logic par_err_q;
  logic replay_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_err_q       <= 1'b0;
      phy_par_clear_o <= 1'b0;
    end else begin
      par_err_q       <= phy_par_err_i;
      phy_par_clear_o <= par_clear_i || replay_clear;
    end
  end

  assign par_err_event_o = par_err_q;

  // replay buffer and recovery
  logic                    pipe_empty;
  logic                    replay_drop;
  logic                    ack_valid;
  row_cmd_t                ack_row;
  col_issue_t              ack_col;
  logic                    unacked;
  logic       [      15:0] replay_count;
  logic       [SKIP_W-1:0] skip;

  assign pipe_empty = (row_launch.op == ROW_NOP) && (col_launch.op == COL_NOP) && !align_any &&
      !pin_entry_q && !pin_replay_q && !pin_recovery_q;

  bhm_replay #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS),
      .SKIP_W   (SKIP_W)
  ) u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .par_lat_i      (par_lat_i),
      .chosen_op_i    (row_cmd_i.op),
      .pin_row_i      (phy_row_cmd_o),
      .pin_col_i      (col_pin_q),
      .pin_entry_i    (pin_entry_q),
      .pin_replay_i   (pin_replay_q),
      .pin_clear_i    (phy_par_clear_o),
      .pipe_empty_i   (pipe_empty),
      .par_err_i      (par_err_q),
      .act_ok_i       (act_ok_i),
      .pre_ok_i       (pre_ok_i),
      .rd_ok_i        (rd_ok_i),
      .wr_ok_i        (wr_ok_i),
      .refpb_ok_i     (refpb_ok_i),
      .prea_ok_i      (prea_ok_i),
      .ref_ok_i       (ref_ok_i),
      .mrs_ok_i       (mrs_ok_i),
      .pde_ok_i       (pde_ok_i),
      .pdx_ok_i       (pdx_ok_i),
      .sre_ok_i       (sre_ok_i),
      .srx_ok_i       (srx_ok_i),
      .rd_credit_ok_i (rd_credit_ok_o),
      .fwd_credit_ok_i(fwd_credit_ok_o),
      .skip_i         (skip),
      .active_o       (replay_active_o),
      .active_next_o  (replay_active_next),
      .issue_o        (replay_issue),
      .issue_replay_o (replay_issue_replay),
      .row_cmd_o      (replay_row_cmd_o),
      .col_issue_o    (replay_col_issue_o),
      .clear_o        (replay_clear),
      .drop_o         (replay_drop),
      .ack_valid_o    (ack_valid),
      .ack_row_o      (ack_row),
      .ack_col_o      (ack_col),
      .unacked_o      (unacked),
      .replay_count_o (replay_count)
  );

  // slot free once the last burst of the write is acknowledged, and the end of
  // a write-back
  assign wdb_free_valid_o   = ack_valid && is_write(ack_col.op) && ack_col.last && !ack_col.check;
  assign wdb_free_idx_o     = ack_col.wdb_idx;
  assign cbc_wb_ack_valid_o = ack_valid && is_write(ack_col.op) && ack_col.check;
  assign cbc_wb_ack_idx_o   = ack_col.cidx;

  always_comb begin
    ack_row_cmd_o = '0;
    if (ack_valid && is_row_cmd(ack_row.op)) begin
      ack_row_cmd_o     = ack_row;
      ack_row_cmd_o.par = row_parity(ack_row);
    end
  end

  logic unused_ack;
  assign unused_ack = ^{
          ack_col.bank,
          ack_col.col,
          ack_col.qidx,
          ack_col.rob_idx,
          ack_col.half,
          ack_col.first,
          ack_col.alloc,
          ack_col.retry,
          ack_col.etype,
          ack_col.row
      };

  // read return
  rd_tag_t    align_tag;
  logic       rd_stray;
  logic       rd_empty;
  logic       merge_push;
  merge_req_t merge_in;
  logic       merge_full;
  logic       merge_empty;

  assign align_tag = '{
          fwd: align_fwd,
          check: col_align_q.check,
          retry: col_align_q.retry,
          etype: col_align_q.etype,
          qidx: col_align_q.qidx,
          rob_idx: col_align_q.rob_idx,
          wdb_idx: col_align_q.wdb_idx,
          cidx: col_align_q.cidx,
          bank: col_align_q.bank,
          row: col_align_q.row,
          slot: col_align_q.col[5:1],
          half: col_align_q.half
      };

  bhm_rd_return #(
      .SKIP_W(SKIP_W)
  ) u_rd_return (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tag_launch_i      (launch_device_read || launch_fwd),
      .fwd_launch_i      (launch_fwd),
      .tag_push_i        (align_device_read || align_fwd),
      .tag_i             (align_tag),
      .fwd_push_i        (align_fwd),
      .fwd_data_i        (wdb_rd_data_i),
      .ack_read_i        (ack_valid && is_device_read(ack_col.op)),
      .ack_fwd_i         (ack_valid && (ack_col.op == COL_FWD)),
      .drop_i            (replay_drop),
      .skip_o            (skip),
      .phy_rdata_i       (phy_rdata_i),
      .phy_rvalid_i      (phy_rvalid_i),
      .fill_valid_o      (cbc_fill_valid_o),
      .fill_idx_o        (cbc_fill_idx_o),
      .fill_data_o       (cbc_fill_data_o),
      .look_idx_o        (cbc_look_idx_o),
      .look_pos_o        (cbc_look_pos_o),
      .look_check_i      (cbc_look_check_i),
      .unpin_valid_o     (cbc_unpin_valid_o),
      .unpin_idx_o       (cbc_unpin_idx_o),
      .inval_valid_o     (cbc_inval_valid_o),
      .inval_idx_o       (cbc_inval_idx_o),
      .inval_pos_o       (cbc_inval_pos_o),
      .rd_credit_ok_o    (rd_credit_ok_o),
      .fwd_credit_ok_o   (fwd_credit_ok_o),
      .rd_done_valid_o   (rd_done_valid_o),
      .rd_done_qidx_o    (rd_done_qidx_o),
      .rd_done_result_o  (rd_done_result_o),
      .rob_line_valid_o  (rob_line_valid_o),
      .rob_line_o        (rob_line_o),
      .merge_valid_o     (merge_push),
      .merge_req_o       (merge_in),
      .scrub_free_valid_o(wdb_scrub_free_valid_o),
      .scrub_free_idx_o  (wdb_scrub_free_idx_o),
      .ecc_event_valid_o (ecc_event_valid_o),
      .ecc_event_o       (ecc_event_o),
      .stray_o           (rd_stray),
      .empty_o           (rd_empty)
  );

  // A line ends at most every second cycle and the write buffer serves each
  // pseudo channel at least every second cycle, so two entries never overflow.
  // The oldest request always waits in the first slot and the others move down
  // behind it, so that the wide request leaves a register without a read select.
  localparam int unsigned MERGE_COUNT_W = $clog2(MERGE_DEPTH + 1);

  merge_req_t [  MERGE_DEPTH-1:0] merge_slot_q;
  merge_req_t [  MERGE_DEPTH-1:0] merge_shift;
  logic       [MERGE_COUNT_W-1:0] merge_count_q;
  logic       [MERGE_COUNT_W-1:0] merge_place;
  logic                           merge_pop;
  logic                           merge_take;

  assign merge_full    = merge_count_q == MERGE_COUNT_W'(MERGE_DEPTH);
  assign merge_empty   = merge_count_q == '0;
  assign merge_valid_o = !merge_empty;
  assign merge_req_o   = merge_slot_q[0];
  assign merge_pop     = merge_valid_o && merge_ready_i;
  assign merge_take    = merge_push && !merge_full;
  assign merge_place   = merge_count_q - MERGE_COUNT_W'(merge_pop);
  assign merge_shift   = merge_slot_q >> $bits(merge_req_t);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) merge_count_q <= '0;
    else merge_count_q <= merge_count_q + MERGE_COUNT_W'(merge_take) - MERGE_COUNT_W'(merge_pop);
  end

  // slots need no reset, they are only read behind the count
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < MERGE_DEPTH; s++) begin
      if (merge_take && 32'(merge_place) == s) merge_slot_q[s] <= merge_in;
      else if (merge_pop) merge_slot_q[s] <= merge_shift[s];
    end
  end

  // wrapping event counters
  logic [    COUNT_W-1:0] act_count_q;
  logic [    COUNT_W-1:0] rd_count_q;
  logic [    COUNT_W-1:0] wr_count_q;
  logic [PAR_COUNT_W-1:0] par_err_count_q;
  logic [PAR_COUNT_W-1:0] stray_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_count_q     <= '0;
      rd_count_q      <= '0;
      wr_count_q      <= '0;
      par_err_count_q <= '0;
      stray_count_q   <= '0;
    end else begin
      if (phy_row_cmd_o.op == ROW_ACT) act_count_q <= act_count_q + 1'b1;
      if (is_device_read(phy_col_cmd_o.op)) rd_count_q <= rd_count_q + 1'b1;
      if (is_write(phy_col_cmd_o.op)) wr_count_q <= wr_count_q + 1'b1;
      if (par_err_q) par_err_count_q <= par_err_count_q + 1'b1;
      if (rd_stray) stray_count_q <= stray_count_q + 1'b1;
    end
  end

  assign stats_o = '{
          act_count: act_count_q,
          rd_count: rd_count_q,
          wr_count: wr_count_q,
          par_err_count: par_err_count_q,
          stray_rd_count: stray_count_q,
          replay_count: replay_count
      };

  assign hold_o = replay_active_o;

  // The flag is registered from the next values of its terms, so that the port is driven by a
  // flop of its own and not by the replay state that fans out across the channel.
  logic recovering_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovering_q <= 1'b0;
    end else begin
      recovering_q <= replay_active_next || choice_replay || choice_recovery ||
          launch_replay_q || launch_recovery_q || align_replay_q || align_recovery_q;
    end
  end

  assign recovering_o = recovering_q;

  // write data leaves the pins WL + 1 cycles after its record, so the port is idle for an
  // update or power step only once that burst has gone
  localparam int unsigned WDATA_FLIGHT_W = 9;

  logic [WDATA_FLIGHT_W-1:0] wdata_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_flight_q <= '0;
    end else if (is_write(phy_col_cmd_o.op)) begin
      wdata_flight_q <= WDATA_FLIGHT_W'(wl_i) + 1'b1;
    end else if (wdata_flight_q != '0) begin
      wdata_flight_q <= wdata_flight_q - 1'b1;
    end
  end

  assign idle_o = rd_empty && pipe_empty && !unacked && !replay_active_o && merge_empty &&
      wdata_flight_q == '0;

  // scheduler contract
  `BHM_ASSERT(RowOpLegal, row_cmd_i.op <= ROW_SRX)
  `BHM_ASSERT(ColOpLegal, col_issue_i.op <= COL_FWD)
  `BHM_ASSERT(ReadWithCredit, is_device_read(col_issue_i.op) |-> $past(rd_credit_ok_o))
  `BHM_ASSERT(WriteDataKnown, align_write |-> !$isunknown({align_data & align_byte_mask, align_ben}
                                                             ))
  `BHM_ASSERT(PoisonKnown, align_data_write |-> !$isunknown(wdb_rd_poison_i))
  `BHM_ASSERT_KNOWN(ParErrKnown, phy_par_err_i)
  `BHM_ASSERT(ParLatInRange, par_lat_i <= 4'(PAR_LAT_MAX))

  // the register passes recovery and replay commands alone
  `BHM_ASSERT(RegisterPassesReplay, $past(replay_active_o) |-> row_cmd_i == $past(replay_row_cmd_o)
                                    && col_issue_i == $past(replay_col_issue_o))

  // port records
  `BHM_ASSERT_KNOWN(RowCmdKnown, phy_row_cmd_o)
  `BHM_ASSERT_KNOWN(ColCmdKnown, phy_col_cmd_o)
  `BHM_ASSERT(RowRecordParity, ^phy_row_cmd_o == 1'b0)
  `BHM_ASSERT(ColRecordParity, ^phy_col_cmd_o == 1'b0)
  `BHM_ASSERT(NoFwdOnPort, phy_col_cmd_o.op != COL_FWD)
  `BHM_ASSERT(WriteDataOnlyWithWrite, ((phy_wdata_o != '0) || (phy_wben_o != '0)) |-> is_write(
                                      phy_col_cmd_o.op))
  `BHM_ASSERT(
      NoCommandWithClear,
      phy_par_clear_o && replay_active_o |-> phy_row_cmd_o.op == ROW_NOP && phy_col_cmd_o.op == COL_NOP)

  // write data and the cache
  `BHM_ASSERT(WholeWordsOnly, align_data_write |-> whole_words(wdb_rd_ben_i))
  `BHM_ASSERT(MergeNoOverflow, !(merge_push && merge_full))
  `BHM_ASSERT(
      RecoveringMatches,
      recovering_q == (replay_active_o || launch_replay_q || launch_recovery_q || align_replay_q || align_recovery_q || pin_replay_q || pin_recovery_q))
  `BHM_ASSERT(MergeValidHeld, merge_valid_o && !merge_ready_i |=> merge_valid_o)
  `BHM_ASSERT(MergeRequestHeld, merge_valid_o && !merge_ready_i |=> $stable(merge_req_o))
  `BHM_ASSERT(MergeCountInRange, merge_count_q <= MERGE_COUNT_W'(MERGE_DEPTH))
  `BHM_ASSERT(WritebackOneBurst, align_writeback |-> col_align_q.first && col_align_q.last)
  `BHM_ASSERT(WritebackNeverAuto, align_writeback |-> col_align_q.op == COL_WR)
  `BHM_ASSERT(
      CheckColumnRange,
      (align_writeback || (align_device_read && col_align_q.check)) |-> col_align_q.col >= COL_W'(CHECK_COL_BASE))

  `BHM_COVER(ActAndReadSameCycle, (phy_row_cmd_o.op == ROW_ACT) && is_device_read(phy_col_cmd_o.op))
  `BHM_COVER(BackToBackWrites, is_write(phy_col_cmd_o.op) && is_write(col_out_d.op))
  `BHM_COVER(WriteFreedAfterReplay, wdb_free_valid_o && recovering_o)

endmodule
