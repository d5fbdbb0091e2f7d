`include "bhm_assert.svh"

module tb_phy_port;
  import bhm_pkg::*;

  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned ROW_BITS = 14;

  timeunit 1ns; timeprecision 1ps;

  // choice to port, and last burst choice to line out beyond RL
  localparam int PORT_LAT = 3;
  localparam int LINE_LAT = 6;
  localparam int RL_MAX = 16;
  localparam int RL_DEEP = 40;
  localparam int SLOTS = WDB_DEPTH;
  localparam int MAX_LIVE_WRITES = 8;
  localparam int PAR_COUNT_MAX = 65535;

  typedef logic [WORDS_PER_BURST-1:0][CHECK_W-1:0] burst_check_t;

  // one command cycle as chosen, with the records and data the pins must show,
  // the device burst a read returns with the check bytes the cache gives it,
  // and the deposit of a data write
  typedef struct packed {
    int                         id;
    row_cmd_t                   row;
    col_issue_t                 col;
    row_cmd_t                   pin_row;
    col_cmd_t                   pin_col;
    logic [BURST_W-1:0]         wdata;
    logic [BURST_BYTES-1:0]     wben;
    logic [BURST_W-1:0]         rdata;
    logic                       rfill;
    logic [CBC_IDX_W-1:0]       rcidx;
    logic [4:0]                 rpos;
    burst_check_t               rcheck;
    logic                       dep_valid;
    logic [CBC_IDX_W-1:0]       dep_idx;
    logic [4:0]                 dep_pos;
    logic [WORDS_PER_BURST-1:0] dep_word;
    burst_check_t               dep_check;
    logic                       dep_unpin;
  } cmd_cycle_t;

  // a data burst as the device returns it, and its expected decode
  typedef struct packed {
    logic [BURST_W-1:0]         data;
    burst_check_t               check;
    logic [BURST_W-1:0]         fixed;
    logic [WORDS_PER_BURST-1:0] ce;
    logic [WORDS_PER_BURST-1:0] ue;
    burst_check_t               synd;
  } burst_dec_t;

  typedef struct packed {
    int         cycle;
    cmd_cycle_t cmd;
  } port_exp_t;

  // a cycle on the pins, as the device saw it
  typedef enum logic [1:0] {
    PIN_NONE     = 2'd0,
    PIN_SCHED    = 2'd1,
    PIN_RECOVERY = 2'd2,
    PIN_REPLAY   = 2'd3
  } pin_kind_e;

  typedef struct packed {
    int         cycle;
    pin_kind_e  kind;
    logic       executed;
    logic       failed;
    logic       live_error;
    cmd_cycle_t cmd;
  } pin_hist_t;

  // recovery as the specification orders it
  typedef enum logic [2:0] {
    M_NORMAL    = 3'd0,
    M_DRAIN     = 3'd1,
    M_EXIT      = 3'd2,
    M_EXIT_WAIT = 3'd3,
    M_WAKE      = 3'd4,
    M_PREA      = 3'd5,
    M_REOPEN    = 3'd6,
    M_REPLAY    = 3'd7
  } model_state_e;

  // directed parity failures
  typedef enum logic [3:0] {
    ARM_NONE         = 4'd0,
    ARM_ROW_OP       = 4'd1,
    ARM_COL_OP       = 4'd2,
    ARM_REC_PREA     = 4'd3,
    ARM_REC_ACT      = 4'd4,
    ARM_REPLAY_WRITE = 4'd5,
    ARM_ANY_ACTIVE   = 4'd6
  } arm_e;

  // everything the end of a line must show
  typedef struct packed {
    int                   choice;
    int                   rl;
    logic [QIDX_W-1:0]    qidx;
    rd_result_e           result;
    logic                 rob;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic                 poison;
    logic [LINE_W-1:0]    data;
    logic                 unpin;
    logic                 inval;
    logic [CBC_IDX_W-1:0] cidx;
    logic [4:0]           inval_pos;
    logic                 merge;
    merge_req_t           merge_req;
    logic                 scrub_free;
    logic [WDB_IDX_W-1:0] wdb_idx;
    logic                 event_valid;
    ecc_event_t           event_exp;
  } line_exp_t;

  // device burst with what the cache sees of it; stale bursts after a reset are not live
  typedef struct packed {
    int                   cycle;
    logic                 live;
    logic [BURST_W-1:0]   data;
    logic                 fill;
    logic [CBC_IDX_W-1:0] cidx;
    logic [4:0]           pos;
    burst_check_t         check;
  } dev_ret_t;

  typedef struct packed {
    int                   cycle;
    logic [WDB_IDX_W-1:0] slot;
  } free_exp_t;

  typedef struct packed {
    logic [WDB_IDX_W-1:0] slot;
    logic [1:0]           todo;
    entry_type_e          etype;
    logic [CBC_IDX_W-1:0] cidx;
    logic [SLOT_W-1:0]    line_slot;
    logic                 started;
  } wr_entry_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1.25 clk_i = ~clk_i;

  // dut ports
  logic         [                3:0] par_lat_i;
  row_cmd_t                           row_cmd_i;
  col_issue_t                         col_issue_i;
  logic                               wdb_rd_en_o;
  logic         [      WDB_IDX_W-1:0] wdb_rd_idx_o;
  logic                               wdb_rd_half_o;
  logic         [        BURST_W-1:0] wdb_rd_data_i;
  logic         [    BURST_BYTES-1:0] wdb_rd_ben_i;
  logic         [WORDS_PER_BURST-1:0] wdb_rd_poison_i;
  logic                               wdb_free_valid_o;
  logic         [      WDB_IDX_W-1:0] wdb_free_idx_o;
  logic                               wdb_scrub_free_valid_o;
  logic         [      WDB_IDX_W-1:0] wdb_scrub_free_idx_o;
  logic                               cbc_wb_rd_en_o;
  logic         [      CBC_IDX_W-1:0] cbc_wb_rd_idx_o;
  logic         [        BURST_W-1:0] cbc_wb_rd_data_i;
  logic         [    BURST_BYTES-1:0] cbc_wb_rd_ben_i;
  logic                               cbc_wb_ack_valid_o;
  logic         [      CBC_IDX_W-1:0] cbc_wb_ack_idx_o;
  logic                               cbc_dep_valid_o;
  logic         [      CBC_IDX_W-1:0] cbc_dep_idx_o;
  logic         [                4:0] cbc_dep_pos_o;
  logic         [WORDS_PER_BURST-1:0] cbc_dep_word_o;
  burst_check_t                       cbc_dep_check_o;
  logic                               cbc_dep_unpin_o;
  logic                               cbc_fill_valid_o;
  logic         [      CBC_IDX_W-1:0] cbc_fill_idx_o;
  logic         [        BURST_W-1:0] cbc_fill_data_o;
  logic         [      CBC_IDX_W-1:0] cbc_look_idx_o;
  logic         [                4:0] cbc_look_pos_o;
  burst_check_t                       cbc_look_check_i;
  logic                               cbc_unpin_valid_o;
  logic         [      CBC_IDX_W-1:0] cbc_unpin_idx_o;
  logic                               cbc_inval_valid_o;
  logic         [      CBC_IDX_W-1:0] cbc_inval_idx_o;
  logic         [                4:0] cbc_inval_pos_o;
  logic                               rd_credit_ok_o;
  logic                               fwd_credit_ok_o;
  logic                               rd_done_valid_o;
  logic         [         QIDX_W-1:0] rd_done_qidx_o;
  rd_result_e                         rd_done_result_o;
  logic                               merge_valid_o;
  merge_req_t                         merge_req_o;
  logic                               merge_ready_i;
  logic                               ecc_event_valid_o;
  ecc_event_t                         ecc_event_o;
  logic                               rob_line_valid_o;
  rob_line_t                          rob_line_o;
  row_cmd_t                           phy_row_cmd_o;
  col_cmd_t                           phy_col_cmd_o;
  logic         [        BURST_W-1:0] phy_wdata_o;
  logic         [    BURST_BYTES-1:0] phy_wben_o;
  logic         [        BURST_W-1:0] phy_rdata_i;
  logic                               phy_rvalid_i;
  logic                               phy_par_err_i;
  logic                               par_clear_i;
  logic                               phy_par_clear_o;
  logic                               par_err_event_o;
  pc_stats_t                          stats_o;
  logic         [      NUM_BANKS-1:0] act_ok_i;
  logic         [      NUM_BANKS-1:0] pre_ok_i;
  logic         [      NUM_BANKS-1:0] rd_ok_i;
  logic         [      NUM_BANKS-1:0] wr_ok_i;
  logic         [      NUM_BANKS-1:0] refpb_ok_i;
  logic                               prea_ok_i;
  logic                               ref_ok_i;
  logic                               mrs_ok_i;
  logic                               pde_ok_i;
  logic                               pdx_ok_i;
  logic                               sre_ok_i;
  logic                               srx_ok_i;
  logic                               replay_active_o;
  row_cmd_t                           replay_row_cmd_o;
  col_issue_t                         replay_col_issue_o;
  logic                               hold_o;
  logic                               recovering_o;
  row_cmd_t                           ack_row_cmd_o;
  logic                               idle_o;

  // the choice reaches the port from the scheduler's command register
  row_cmd_t                           row_cmd_q;
  col_issue_t                         col_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cmd_q   <= '0;
      col_issue_q <= '0;
    end else begin
      row_cmd_q   <= row_cmd_i;
      col_issue_q <= col_issue_i;
    end
  end

  bhm_phy_port #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .par_lat_i             (par_lat_i),
      .wl_i                  (TIMING_DEFAULT.wl),
      .row_cmd_i             (row_cmd_q),
      .col_issue_i           (col_issue_q),
      .act_ok_i              (act_ok_i),
      .pre_ok_i              (pre_ok_i),
      .rd_ok_i               (rd_ok_i),
      .wr_ok_i               (wr_ok_i),
      .refpb_ok_i            (refpb_ok_i),
      .prea_ok_i             (prea_ok_i),
      .ref_ok_i              (ref_ok_i),
      .mrs_ok_i              (mrs_ok_i),
      .pde_ok_i              (pde_ok_i),
      .pdx_ok_i              (pdx_ok_i),
      .sre_ok_i              (sre_ok_i),
      .srx_ok_i              (srx_ok_i),
      .replay_active_o       (replay_active_o),
      .replay_row_cmd_o      (replay_row_cmd_o),
      .replay_col_issue_o    (replay_col_issue_o),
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
      .cbc_wb_rd_en_o        (cbc_wb_rd_en_o),
      .cbc_wb_rd_idx_o       (cbc_wb_rd_idx_o),
      .cbc_wb_rd_data_i      (cbc_wb_rd_data_i),
      .cbc_wb_rd_ben_i       (cbc_wb_rd_ben_i),
      .cbc_wb_ack_valid_o    (cbc_wb_ack_valid_o),
      .cbc_wb_ack_idx_o      (cbc_wb_ack_idx_o),
      .cbc_dep_valid_o       (cbc_dep_valid_o),
      .cbc_dep_idx_o         (cbc_dep_idx_o),
      .cbc_dep_pos_o         (cbc_dep_pos_o),
      .cbc_dep_word_o        (cbc_dep_word_o),
      .cbc_dep_check_o       (cbc_dep_check_o),
      .cbc_dep_unpin_o       (cbc_dep_unpin_o),
      .cbc_fill_valid_o      (cbc_fill_valid_o),
      .cbc_fill_idx_o        (cbc_fill_idx_o),
      .cbc_fill_data_o       (cbc_fill_data_o),
      .cbc_look_idx_o        (cbc_look_idx_o),
      .cbc_look_pos_o        (cbc_look_pos_o),
      .cbc_look_check_i      (cbc_look_check_i),
      .cbc_unpin_valid_o     (cbc_unpin_valid_o),
      .cbc_unpin_idx_o       (cbc_unpin_idx_o),
      .cbc_inval_valid_o     (cbc_inval_valid_o),
      .cbc_inval_idx_o       (cbc_inval_idx_o),
      .cbc_inval_pos_o       (cbc_inval_pos_o),
      .rd_credit_ok_o        (rd_credit_ok_o),
      .fwd_credit_ok_o       (fwd_credit_ok_o),
      .rd_done_valid_o       (rd_done_valid_o),
      .rd_done_qidx_o        (rd_done_qidx_o),
      .rd_done_result_o      (rd_done_result_o),
      .rob_line_valid_o      (rob_line_valid_o),
      .rob_line_o            (rob_line_o),
      .merge_valid_o         (merge_valid_o),
      .merge_req_o           (merge_req_o),
      .merge_ready_i         (merge_ready_i),
      .ecc_event_valid_o     (ecc_event_valid_o),
      .ecc_event_o           (ecc_event_o),
      .phy_row_cmd_o         (phy_row_cmd_o),
      .phy_col_cmd_o         (phy_col_cmd_o),
      .phy_wdata_o           (phy_wdata_o),
      .phy_wben_o            (phy_wben_o),
      .phy_rdata_i           (phy_rdata_i),
      .phy_rvalid_i          (phy_rvalid_i),
      .phy_par_err_i         (phy_par_err_i),
      .par_clear_i           (par_clear_i),
      .phy_par_clear_o       (phy_par_clear_o),
      .hold_o                (hold_o),
      .recovering_o          (recovering_o),
      .ack_row_cmd_o         (ack_row_cmd_o),
      .idle_o                (idle_o),
      .par_err_event_o       (par_err_event_o),
      .stats_o               (stats_o)
  );

  // test state
  int                                cyc = 0;
  int                                debug_from = 0;
  int                                errors = 0;
  int                                rl;

  // stimulus mix in percent
  int                                p_line;
  int                                p_write;
  int                                p_fwd;
  int                                p_par_err;
  int                                p_ready;
  bit                                power_ops;
  bit                                check_rd_credit;
  bit                                check_latency;
  bit                                loose;

  int                                p_fill;
  int                                p_errors;
  int                                p_retry;
  int                                p_writeback;
  int                                p_merge_ready;

  // write buffer model, words whole or absent, with the poison of merged words
  logic         [       BURST_W-1:0] wdb_data_mem        [      SLOTS] [2];
  logic         [   BURST_BYTES-1:0] wdb_ben_mem         [      SLOTS] [2];
  logic         [WORDS_PER_LINE-1:0] wdb_poison_mem      [      SLOTS];
  bit                                slot_busy           [      SLOTS];
  bit                                slot_fwd_open       [      SLOTS];
  wr_entry_t                         wr_live             [          $];

  // cache stand-in: write-back data and masks, one per entry
  logic         [       BURST_W-1:0] wb_data_mem         [CBC_ENTRIES];
  logic         [   BURST_BYTES-1:0] wb_ben_mem          [CBC_ENTRIES];
  int                                wb_open;

  // read lines
  bit                                line_open;
  bit                                line_filled;
  bit                                line_first_fwd;
  logic                              line_second_half;
  logic         [     ROB_IDX_W-1:0] line_rob_idx;
  logic         [        QIDX_W-1:0] line_qidx;
  entry_type_e                       line_etype;
  logic                              line_retry;
  logic         [     CBC_IDX_W-1:0] line_cidx;
  logic         [        SLOT_W-1:0] line_slot;
  logic         [    MAX_BANK_W-1:0] line_bank;
  logic         [     MAX_ROW_W-1:0] line_row;
  logic         [     WDB_IDX_W-1:0] line_wdb_idx;
  bit                                line_clean;
  burst_dec_t                        line_first_dec;
  logic         [     ROB_IDX_W-1:0] next_rob_idx;

  port_exp_t                         port_q              [          $];
  line_exp_t                         line_q              [          $];
  dev_ret_t                          dev_q               [          $];
  merge_req_t                        merge_exp_q         [          $];
  int                                next_id;
  dev_ret_t                          cur_ret;
  bit                                cur_ret_valid;
  bit                                merge_waited;

  // device and parity reports
  pin_hist_t                         pin_hist            [          $];
  bit                                dev_listening;
  bit                                clear_expected;
  bit                                clear_request;
  arm_e                              arm_q               [          $];
  int unsigned                       arm_op;
  int                                arm_wait;

  // reference model of acknowledgement and recovery
  cmd_cycle_t                        unacked             [          $];
  model_state_e                      mstate;
  int                                replay_idx;
  bit           [     NUM_BANKS-1:0] acked_open;
  logic         [      ROW_BITS-1:0] acked_row           [  NUM_BANKS];
  bit                                acked_pd;
  bit                                acked_sr;
  bit                                tracker_pd;
  bit                                tracker_sr;
  bit           [     NUM_BANKS-1:0] reopen_left;
  int                                drain_left;
  row_cmd_t                          script_q            [          $];

  // with forwarded reads, device reads are followed by their order alone
  dev_ret_t                          read_order_q        [          $];
  bit                                slot_done           [      SLOTS];

  // reference counts
  longint                            act_model;
  longint                            rd_model;
  longint                            wr_model;
  longint                            par_model;
  longint                            stray_model;
  longint                            replay_model;

  // figures
  int                                read_bursts;
  int                                lines_seen;
  int                                fwd_bursts;
  int                                write_bursts;
  int                                frees_seen;
  int                                rd_credit_low;
  int                                fwd_credit_low;
  int                                max_line_lat;
  int                                recoveries_seen;
  int                                replayed_cycles;
  int                                replayed_writes;
  int                                second_errors;
  int                                reads_dropped;
  int                                exits_replayed;
  row_op_e                           wake_op;
  int                                wakes_seen;
  int                                fills_seen;
  int                                ce_lines;
  int                                ue_lines;
  int                                retries_seen;
  int                                merges_seen;
  int                                scrub_frees;
  int                                deposits_seen;
  int                                poisoned_deposits;
  int                                replayed_deposits;
  int                                writebacks;
  int                                wb_acks;
  int                                replayed_writebacks;

  function automatic logic [CHECK_W-1:0] encode(logic [WORD_W-1:0] data);
    return bhm_ecc_ref_pkg::hsiao_encode(data);
  endfunction

  bhm_ecc_ref_pkg::hsiao_columns_t h_col;

  function automatic logic [BURST_W-1:0] rand_burst();
    logic [BURST_W-1:0] value;
    for (int i = 0; i < BURST_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [BURST_BYTES-1:0] rand_ben();
    return $urandom();
  endfunction

  function automatic logic [BURST_BYTES-1:0] rand_word_ben();
    logic [BURST_BYTES-1:0] ben;
    for (int w = 0; w < WORDS_PER_BURST; w++) ben[8*w+:8] = {8{1'($urandom_range(1))}};
    return ben;
  endfunction

  function automatic void fill_slot(int slot);
    for (int h = 0; h < 2; h++) begin
      wdb_data_mem[slot][h] = rand_burst();
      wdb_ben_mem[slot][h]  = rand_word_ben();
    end
    wdb_poison_mem[slot] = '0;
  endfunction

  // A data burst as read. Errors are injected into words of a chosen kind, so
  // the expected decode is known without decoding: a single flip of a data or
  // check bit is corrected, two data bits or a poisoned check byte are not.
  function automatic burst_dec_t make_burst(bit clean);
    burst_dec_t b;
    for (int w = 0; w < WORDS_PER_BURST; w++) begin
      logic [WORD_W-1:0] word;
      logic [CHECK_W-1:0] check;
      int kind;
      int j;
      int k;
      word = {$urandom(), $urandom()};
      check = encode(word);
      b.fixed[WORD_W*w+:WORD_W] = word;
      b.ce[w] = 1'b0;
      b.ue[w] = 1'b0;
      kind = clean ? 0 : $urandom_range(99);
      if (kind >= 55 && kind < 70) begin
        j = $urandom_range(WORD_W - 1);
        word[j] = !word[j];
        b.ce[w] = 1'b1;
      end else if (kind >= 70 && kind < 80) begin
        check[$urandom_range(CHECK_W-1)] ^= 1'b1;
        b.ce[w] = 1'b1;
      end else if (kind >= 80 && kind < 92) begin
        j = $urandom_range(WORD_W - 1);
        k = (j + 1 + $urandom_range(WORD_W - 2)) % WORD_W;
        word[j] = !word[j];
        word[k] = !word[k];
        b.ue[w] = 1'b1;
        b.fixed[WORD_W*w+:WORD_W] = word;
      end else if (kind >= 92) begin
        check ^= 8'hFF;
        b.ue[w] = 1'b1;
      end
      b.data[WORD_W*w+:WORD_W] = word;
      b.check[w] = check;
      b.synd[w] = check ^ encode(word);
    end
    return b;
  endfunction

  function automatic burst_dec_t forwarded_burst(logic [BURST_W-1:0] data);
    burst_dec_t b;
    b       = '0;
    b.data  = data;
    b.fixed = data;
    return b;
  endfunction

  function automatic logic ref_row_par(row_cmd_t cmd);
    logic p;
    p = 1'b0;
    for (int i = 1; i < $bits(row_cmd_t); i++) p ^= cmd[i];
    return p;
  endfunction

  function automatic logic ref_col_par(col_cmd_t cmd);
    logic p;
    p = 1'b0;
    for (int i = 1; i < $bits(col_cmd_t); i++) p ^= cmd[i];
    return p;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endfunction

  function automatic bit is_device_read(col_op_e op);
    return op inside {COL_RD, COL_RDA};
  endfunction

  function automatic bit is_write(col_op_e op);
    return op inside {COL_WR, COL_WRA};
  endfunction

  function automatic row_cmd_t pin_row_of(row_cmd_t row);
    row_cmd_t pin;
    pin = '0;
    if (row.op != ROW_NOP) begin
      pin     = row;
      pin.par = ref_row_par(pin);
    end
    return pin;
  endfunction

  function automatic void reset_models();
    wr_live.delete();
    port_q.delete();
    line_q.delete();
    dev_q.delete();
    pin_hist.delete();
    unacked.delete();
    script_q.delete();
    read_order_q.delete();
    merge_exp_q.delete();
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s]     = 1'b0;
      slot_done[s]     = 1'b0;
      slot_fwd_open[s] = 1'b0;
      fill_slot(s);
    end
    for (int e = 0; e < CBC_ENTRIES; e++) begin
      wb_data_mem[e] = rand_burst();
      wb_ben_mem[e]  = rand_ben();
    end
    wb_open        = 0;
    cur_ret_valid  = 1'b0;
    merge_waited   = 1'b0;
    line_open      = 1'b0;
    line_filled    = 1'b0;
    next_rob_idx   = '0;
    dev_listening  = 1'b1;
    clear_expected = 1'b0;
    clear_request  = 1'b0;
    arm_q.delete();
    arm_wait    = 0;
    mstate      = M_NORMAL;
    replay_idx  = 0;
    acked_open  = '0;
    acked_pd    = 1'b0;
    acked_sr    = 1'b0;
    tracker_pd  = 1'b0;
    tracker_sr  = 1'b0;
    reopen_left = '0;
    drain_left  = 0;
    for (int b = 0; b < NUM_BANKS; b++) acked_row[b] = '0;
    act_model    = 0;
    rd_model     = 0;
    wr_model     = 0;
    par_model    = 0;
    stray_model  = 0;
    replay_model = 0;
  endfunction

  // write buffer, one-cycle registered read
  always @(posedge clk_i) begin
    if (wdb_rd_en_o) begin
      wdb_rd_data_i <= wdb_data_mem[wdb_rd_idx_o][wdb_rd_half_o];
      wdb_rd_ben_i <= wdb_ben_mem[wdb_rd_idx_o][wdb_rd_half_o];
      wdb_rd_poison_i <= wdb_poison_mem[wdb_rd_idx_o][WORDS_PER_BURST*wdb_rd_half_o+:WORDS_PER_BURST];
    end else begin
      wdb_rd_data_i   <= rand_burst();
      wdb_rd_ben_i    <= rand_ben();
      wdb_rd_poison_i <= $urandom();
    end
  end

  // cache stand-in, registered write-back read
  always @(posedge clk_i) begin
    if (rst_ni && cbc_wb_rd_en_o && wdb_rd_en_o) fail("write buffer and cache read together");
    if (cbc_wb_rd_en_o) begin
      cbc_wb_rd_data_i <= wb_data_mem[cbc_wb_rd_idx_o];
      cbc_wb_rd_ben_i  <= wb_ben_mem[cbc_wb_rd_idx_o];
    end else begin
      cbc_wb_rd_data_i <= rand_burst();
      cbc_wb_rd_ben_i  <= rand_ben();
    end
  end

  always @(posedge clk_i) cyc <= cyc + 1;

  // cycle watchdog: a passing run takes about 220,000 cycles
  localparam int WATCHDOG_CYCLES = 2_000_000;

  always @(posedge clk_i) begin
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cyc);
  end

  `BHM_ASSERT(FreeIndexKnown, wdb_free_valid_o |-> !$isunknown(wdb_free_idx_o))
  `BHM_ASSERT(LineKnown, rob_line_valid_o |-> !$isunknown(rob_line_o))

  // model: the acknowledged state and the recovery sequence
  function automatic void model_next_after_clear();
    if (acked_pd || acked_sr) begin
      mstate = (unacked.size() == 0) ? M_NORMAL : M_EXIT;
    end else if (tracker_pd || tracker_sr) begin
      mstate  = M_WAKE;
      wake_op = tracker_pd ? ROW_PDX : ROW_SRX;
    end else begin
      mstate = M_PREA;
    end
  endfunction

  function automatic void model_after_reopen();
    mstate = (replay_idx < unacked.size()) ? M_REPLAY : M_NORMAL;
  endfunction

  function automatic void model_ack(cmd_cycle_t cmd);
    int b;
    if (unacked.size() == 0) begin
      fail("acknowledgement without an unacknowledged cycle in the model");
      return;
    end
    if (unacked[0].id != cmd.id) fail("acknowledged cycle is not the oldest");
    void'(unacked.pop_front());
    if (replay_idx > 0) replay_idx--;
    b = int'(cmd.row.bank) % NUM_BANKS;
    case (cmd.row.op)
      ROW_ACT: begin
        acked_open[b] = 1'b1;
        acked_row[b]  = cmd.row.row[ROW_BITS-1:0];
      end
      ROW_PRE:  acked_open[b] = 1'b0;
      ROW_PREA: acked_open = '0;
      ROW_PDE:  acked_pd = 1'b1;
      ROW_PDX:  acked_pd = 1'b0;
      ROW_SRE:  acked_sr = 1'b1;
      ROW_SRX:  acked_sr = 1'b0;
      default:  ;
    endcase
    if (cmd.col.op inside {COL_RDA, COL_WRA}) acked_open[int'(cmd.col.bank)%NUM_BANKS] = 1'b0;
    if (mstate == M_EXIT_WAIT && !acked_pd && !acked_sr) begin
      if (replay_idx >= unacked.size()) mstate = M_NORMAL;
      else if (tracker_pd || tracker_sr) begin
        mstate  = M_WAKE;
        wake_op = tracker_pd ? ROW_PDX : ROW_SRX;
      end else begin
        mstate = M_PREA;
      end
    end
  endfunction

  // The report driven in the previous cycle is in the port's register now, so its
  // acknowledgement, slot free and acknowledged row command are due in this cycle.
  task automatic check_report();
    pin_hist_t                 h;
    bit                        exp_free;
    logic      [WDB_IDX_W-1:0] exp_slot;
    row_cmd_t                  exp_ack_row;
    bit                        exp_wb;
    logic      [CBC_IDX_W-1:0] exp_wb_idx;
    exp_wb      = 1'b0;
    exp_wb_idx  = '0;
    exp_free    = 1'b0;
    exp_slot    = '0;
    exp_ack_row = '0;
    // PAR_LAT changes only while the port is quiet, so older cycles carry nothing
    while (pin_hist.size() != 0 && pin_hist[0].cycle + int'(par_lat_i) + 1 < cyc) begin
      if (pin_hist[0].failed || pin_hist[0].kind != PIN_NONE)
        fail("report lost at a PAR_LAT change");
      void'(pin_hist.pop_front());
    end
    if (pin_hist.size() != 0 && pin_hist[0].cycle + int'(par_lat_i) + 1 == cyc) begin
      h = pin_hist.pop_front();
      if (loose) begin
        if (h.live_error) begin
          replay_model++;
          recoveries_seen++;
        end
      end else if (h.live_error) begin
        // the unacknowledged set is frozen until the clear
        mstate = M_DRAIN;
        replay_idx = 0;
        drain_left = PORT_LAT + 1;
        reopen_left = '0;
        replay_model++;
        recoveries_seen++;
        foreach (pin_hist[i]) pin_hist[i].executed = 1'b0;
      end else if (h.executed && h.kind inside {PIN_SCHED, PIN_REPLAY}) begin
        model_ack(h.cmd);
        exp_ack_row = h.cmd.pin_row;
        if (is_write(h.cmd.col.op) && h.cmd.col.check) begin
          exp_wb     = 1'b1;
          exp_wb_idx = h.cmd.col.cidx;
        end else if (is_write(h.cmd.col.op) && h.cmd.col.last) begin
          exp_free = 1'b1;
          exp_slot = h.cmd.col.wdb_idx;
        end
      end
    end

    // a write-back ends once, after it was chosen
    if (cbc_wb_ack_valid_o) begin
      wb_open--;
      wb_acks++;
      if (wb_open < 0) fail("write-back acknowledged more often than chosen");
    end
    if (loose) begin
      // a slot is freed once, after its last burst was chosen
      if (wdb_free_valid_o) begin
        if (!slot_done[wdb_free_idx_o]) fail("slot freed before its last burst");
        slot_done[wdb_free_idx_o] = 1'b0;
        slot_busy[wdb_free_idx_o] = 1'b0;
        fill_slot(int'(wdb_free_idx_o));
        frees_seen++;
      end
      return;
    end
    if (cbc_wb_ack_valid_o !== exp_wb) begin
      fail(
          exp_wb ? "write-back not ended at its acknowledgement" :
                    "write-back ended without an acknowledged write-back");
    end else if (exp_wb && cbc_wb_ack_idx_o != exp_wb_idx) begin
      fail("write-back ended on the wrong cache entry");
    end
    if (ack_row_cmd_o !== exp_ack_row) begin
      fail($sformatf("acknowledged row command %h, expected %h", ack_row_cmd_o, exp_ack_row));
    end
    if (wdb_free_valid_o !== exp_free) begin
      fail(
          exp_free ? "slot not freed at the acknowledgement of its last burst" :
                      "slot freed without an acknowledged last burst");
    end else if (exp_free) begin
      if (wdb_free_idx_o != exp_slot) fail("freed slot index");
      frees_seen++;
      // the slot is refilled at once, so a late buffer read shows up as bad data
      fill_slot(int'(exp_slot));
      slot_busy[exp_slot] = 1'b0;
    end
  endtask

  function automatic bit pins_active();
    return phy_row_cmd_o.op != ROW_NOP || phy_col_cmd_o.op != COL_NOP || phy_wdata_o != '0 ||
        phy_wben_o != '0;
  endfunction

  function automatic bit pins_match(cmd_cycle_t c);
    return phy_row_cmd_o === c.pin_row && phy_col_cmd_o === c.pin_col &&
        phy_wdata_o === c.wdata && phy_wben_o === c.wben;
  endfunction

  // Check bytes go to the cache in the cycle a data write is on the pins, again
  // at a replay, and only the original last burst ends the write's pin.
  task automatic check_deposit(cmd_cycle_t cmd, bit replay);
    if (cbc_dep_valid_o !== cmd.dep_valid) begin
      fail($sformatf("deposit valid %b, expected %b", cbc_dep_valid_o, cmd.dep_valid));
      return;
    end
    if (!cmd.dep_valid) begin
      if (cbc_dep_unpin_o !== 1'b0) fail("write unpinned without a deposit");
      return;
    end
    deposits_seen++;
    if (replay) replayed_deposits++;
    if (cbc_dep_idx_o != cmd.dep_idx) fail("deposit cache entry");
    if (cbc_dep_pos_o != cmd.dep_pos) fail("deposit position");
    if (cbc_dep_word_o !== cmd.dep_word) fail("deposit word enables");
    for (int w = 0; w < WORDS_PER_BURST; w++) begin
      if (cbc_dep_check_o[w] !== cmd.dep_check[w]) begin
        fail($sformatf(
             "deposit check byte %0d is %h, expected %h", w, cbc_dep_check_o[w], cmd.dep_check[w]));
      end
    end
    if (cbc_dep_unpin_o !== (cmd.dep_unpin && !replay)) begin
      fail(replay ? "replayed write unpinned" : "write unpin at its last burst");
    end
  endtask

  // a recovery or replayed cycle on the pins, checked against the model's next step
  task automatic match_recovery(output pin_kind_e kind, output cmd_cycle_t cmd);
    kind = PIN_RECOVERY;
    cmd = '0;
    cmd.id = -1;
    // replayed cycles chosen before a second error still reach the pins in the drain
    if (mstate == M_DRAIN && cbc_dep_valid_o) begin
      replayed_deposits++;
      if (!is_write(phy_col_cmd_o.op) || cbc_dep_unpin_o) fail("deposit in the drain");
    end else if (!(mstate inside {M_EXIT, M_REPLAY}) && cbc_dep_valid_o) begin
      fail($sformatf("deposit in a recovery cycle, state %0d", mstate));
    end
    case (mstate)
      M_DRAIN: begin
        // commands already chosen when the error was reported reach the pins, ignored
        if (drain_left <= 0) fail("command on the pins after the drain, before the clear");
      end
      M_EXIT: begin
        kind = PIN_REPLAY;
        cmd  = unacked[replay_idx];
        if (!pins_match(cmd)) fail("replayed exit differs from the unacknowledged cycle");
        check_deposit(cmd, 1'b1);
        replay_idx++;
        exits_replayed++;
        mstate = M_EXIT_WAIT;
      end
      M_WAKE: begin
        // the tracker's state was taken at the clear; the exit itself updated it at its choice
        if (phy_row_cmd_o !== pin_row_of(
                '{op: wake_op, default: '0}
            ) || phy_col_cmd_o.op != COL_NOP) begin
          fail($sformatf("expected the recovery exit %0d, got row %0d", wake_op, phy_row_cmd_o.op));
        end
        wakes_seen++;
        mstate = M_PREA;
      end
      M_PREA: begin
        if (phy_row_cmd_o !== pin_row_of(
                '{op: ROW_PREA, default: '0}
            ) || phy_col_cmd_o.op != COL_NOP) begin
          fail($sformatf("expected the recovery PREA, got row %0d", phy_row_cmd_o.op));
        end
        reopen_left = acked_open;
        mstate = M_REOPEN;
        if (reopen_left == '0) model_after_reopen();
      end
      M_REOPEN: begin
        int b;
        b = int'(phy_row_cmd_o.bank);
        if (phy_row_cmd_o.op != ROW_ACT || b >= NUM_BANKS || !reopen_left[b % NUM_BANKS] ||
            phy_row_cmd_o.row != MAX_ROW_W'(acked_row[b % NUM_BANKS]) ||
            phy_col_cmd_o.op != COL_NOP) begin
          fail($sformatf("unexpected reopening ACT bank %0d row %0d", b, phy_row_cmd_o.row));
        end else begin
          reopen_left[b] = 1'b0;
        end
        if (reopen_left == '0) model_after_reopen();
      end
      M_REPLAY: begin
        kind = PIN_REPLAY;
        cmd  = unacked[replay_idx];
        if (!pins_match(cmd)) begin
          fail($sformatf(
               "replayed cycle %0d differs: row %h col %h, expected row %h col %h",
               cmd.id,
               phy_row_cmd_o,
               phy_col_cmd_o,
               cmd.pin_row,
               cmd.pin_col
               ));
        end
        check_deposit(cmd, 1'b1);
        replayed_cycles++;
        if (is_write(cmd.col.op)) replayed_writes++;
        if (is_write(cmd.col.op) && cmd.col.check) replayed_writebacks++;
        replay_idx++;
        if (replay_idx >= unacked.size()) mstate = M_NORMAL;
      end
      default: fail("record without a command");
    endcase
  endtask

  // directed failures pick the pin cycle by what it carries
  function automatic bit armed_hit(pin_kind_e kind, cmd_cycle_t cmd);
    if (arm_q.size() == 0 || arm_wait > 0) return 1'b0;
    case (arm_q[0])
      ARM_ROW_OP: return phy_row_cmd_o.op == row_op_e'(arm_op);
      ARM_COL_OP: return phy_col_cmd_o.op == col_op_e'(arm_op);
      ARM_REC_PREA: return kind == PIN_RECOVERY && phy_row_cmd_o.op == ROW_PREA;
      ARM_REC_ACT: return kind == PIN_RECOVERY && phy_row_cmd_o.op == ROW_ACT;
      ARM_REPLAY_WRITE: return kind == PIN_REPLAY && is_write(phy_col_cmd_o.op);
      ARM_ANY_ACTIVE: return pins_active();
      default: return 1'b0;
    endcase
  endfunction

  // port checks and the device's view of the pins
  task automatic check_port();
    port_exp_t  exp;
    pin_kind_e  kind;
    cmd_cycle_t cmd;
    pin_hist_t  h;
    bit         fail_now;

    if (^phy_row_cmd_o !== 1'b0) fail("row record parity");
    if (^phy_col_cmd_o !== 1'b0) fail("column record parity");
    kind = PIN_NONE;
    cmd = '0;
    cmd.id = -1;
    if (mstate == M_DRAIN) drain_left--;

    if (port_q.size() != 0 && port_q[0].cycle + PORT_LAT == cyc) begin
      exp  = port_q.pop_front();
      kind = PIN_SCHED;
      cmd  = exp.cmd;
      if (phy_row_cmd_o !== cmd.pin_row) begin
        fail($sformatf("row record %h, expected %h", phy_row_cmd_o, cmd.pin_row));
      end
      if (phy_col_cmd_o !== cmd.pin_col) begin
        fail($sformatf("column record %h, expected %h", phy_col_cmd_o, cmd.pin_col));
      end
      if (phy_wdata_o !== cmd.wdata) fail("write data");
      if (phy_wben_o !== cmd.wben) fail("write byte enables");
      check_deposit(cmd, 1'b0);
      if (cmd.row.op != ROW_NOP || cmd.col.op != COL_NOP) unacked.push_back(cmd);
      else kind = PIN_NONE;
    end else if (pins_active() && loose) begin
      kind = PIN_RECOVERY;
      if (cbc_dep_valid_o) begin
        replayed_deposits++;
        if (!is_write(phy_col_cmd_o.op) || phy_col_cmd_o.col >= COL_W'(CHECK_COL_BASE)) begin
          fail("deposit without a data write on the pins");
        end
        if (cbc_dep_unpin_o) fail("replayed write unpinned");
      end
    end else if (pins_active()) begin
      match_recovery(kind, cmd);
    end else if (cbc_dep_valid_o) begin
      fail("deposit without a write on the pins");
    end else if (mstate == M_REPLAY && replay_idx < unacked.size() &&
                 unacked[replay_idx].pin_row.op == ROW_NOP &&
                 unacked[replay_idx].pin_col.op == COL_NOP) begin
      fail("an unacknowledged cycle without pin records cannot be followed by this model");
    end

    // the clear comes alone, after every ignored command
    if (phy_par_clear_o) begin
      if (pins_active()) fail("command in the cycle of the parity clear");
      if (loose) begin
        if (!recovering_o) fail("parity clear outside recovery");
      end else if (mstate == M_DRAIN) begin
        foreach (port_q[i]) begin
          if (port_q[i].cmd.row.op != ROW_NOP || port_q[i].cmd.col.op != COL_NOP) begin
            fail("clear before every chosen command reached the pins");
          end
        end
        model_next_after_clear();
        if (mstate == M_REOPEN && acked_open == '0) model_after_reopen();
      end else if (!clear_expected) begin
        fail("parity clear without an error or a request");
      end
      clear_expected = 1'b0;
    end

    // device: a failing cycle and every later one are ignored until the clear
    fail_now = $urandom_range(999) < p_par_err;
    if (armed_hit(kind, cmd)) begin
      fail_now = 1'b1;
      void'(arm_q.pop_front());
      if (arm_q.size() != 0) second_errors++;
    end else if (arm_wait > 0) begin
      arm_wait--;
    end
    if (debug_from > 0 && cyc >= debug_from && cyc < debug_from + 60) begin
      $display(
          "dbg %0d pins row %0d b%0d col %0d clr %0d kind %0d fail %0d listen %0d mstate %0d unacked %0d ridx %0d err_in %0d arms %0d wait %0d lat %0d p %0d",
          cyc, phy_row_cmd_o.op, phy_row_cmd_o.bank, phy_col_cmd_o.op, phy_par_clear_o, kind,
          fail_now, dev_listening, mstate, unacked.size(), replay_idx, phy_par_err_i, arm_q.size(),
          arm_wait, par_lat_i, p_par_err);
    end
    h.cycle      = cyc;
    h.kind       = kind;
    h.cmd        = cmd;
    h.failed     = fail_now;
    h.live_error = fail_now && dev_listening && !phy_par_clear_o;
    h.executed   = dev_listening && !fail_now && !phy_par_clear_o;
    pin_hist.push_back(h);
    if (fail_now) dev_listening = 1'b0;
    if (phy_par_clear_o) dev_listening = 1'b1;

    if (phy_row_cmd_o.op == ROW_ACT) act_model++;
    if (is_device_read(phy_col_cmd_o.op)) rd_model++;
    if (is_write(phy_col_cmd_o.op)) wr_model++;

    // device read return
    if (is_device_read(phy_col_cmd_o.op) && h.executed) begin
      dev_ret_t ret;
      ret = '{
          cycle: cyc + rl,
          live: 1'b1,
          data: cmd.rdata,
          fill: cmd.rfill,
          cidx: cmd.rcidx,
          pos: cmd.rpos,
          check: cmd.rcheck
      };
      if (loose) begin
        // every device read runs exactly once and in order, so its burst is the next
        if (read_order_q.size() == 0) fail("device read executed more often than chosen");
        else ret = read_order_q.pop_front();
        ret.cycle = cyc + rl;
      end
      dev_q.push_back(ret);
    end else if (is_device_read(phy_col_cmd_o.op)) begin
      reads_dropped++;
    end
  endtask

  // every output of a line's end, in the one cycle it is due
  task automatic check_lines();
    line_exp_t exp;
    bit        due;
    due = rd_done_valid_o === 1'b1;
    exp = '0;
    if (due) begin
      lines_seen++;
      if (line_q.size() == 0) begin
        fail("line done without a read");
        due = 1'b0;
      end else begin
        exp = line_q.pop_front();
        if (rd_done_qidx_o != exp.qidx) fail("read done queue index");
        if (rd_done_result_o !== exp.result) begin
          fail($sformatf("line result %0d, expected %0d", rd_done_result_o, exp.result));
        end
        if (check_latency && cyc > exp.choice + exp.rl + LINE_LAT) fail("line late");
        if (cyc - exp.choice - exp.rl > max_line_lat) max_line_lat = cyc - exp.choice - exp.rl;
        if (exp.result == RD_RETRY) retries_seen++;
        if (exp.event_valid && exp.event_exp.ce) ce_lines++;
        if (exp.event_valid && exp.event_exp.ue) ue_lines++;
      end
    end

    if (rob_line_valid_o !== exp.rob) begin
      fail(exp.rob ? "line not written to the reorder buffer" : "reorder-buffer line not due");
    end else if (exp.rob) begin
      if (rob_line_o.rob_idx != exp.rob_idx) fail("line reorder index");
      if (rob_line_o.poison !== exp.poison) fail("line poison");
      if (rob_line_o.data !== exp.data) fail("line data");
    end

    if (cbc_unpin_valid_o !== exp.unpin) begin
      fail(exp.unpin ? "line end without unpin" : "unpin not due");
    end else if (exp.unpin && cbc_unpin_idx_o != exp.cidx) begin
      fail("unpin cache entry");
    end

    if (cbc_inval_valid_o !== exp.inval) begin
      fail(exp.inval ? "retry without invalidation" : "invalidation not due");
    end else if (exp.inval && (cbc_inval_idx_o != exp.cidx || cbc_inval_pos_o != exp.inval_pos)) begin
      fail("invalidated bytes");
    end

    if (ecc_event_valid_o !== exp.event_valid) begin
      fail(exp.event_valid ? "decode event missing" : "decode event not due");
    end else if (exp.event_valid && ecc_event_o !== exp.event_exp) begin
      fail($sformatf("decode event %p, expected %p", ecc_event_o, exp.event_exp));
    end

    if (wdb_scrub_free_valid_o !== exp.scrub_free) begin
      fail(exp.scrub_free ? "clean scrub slot not freed" : "scrub slot freed");
    end else if (exp.scrub_free) begin
      if (wdb_scrub_free_idx_o != exp.wdb_idx) fail("scrub slot index");
      scrub_frees++;
    end

    if (exp.merge) merge_exp_q.push_back(exp.merge_req);

    if (check_latency && line_q.size() != 0 && cyc > line_q[0].choice + line_q[0].rl + LINE_LAT)
    begin
      fail("line missing");
      void'(line_q.pop_front());
    end
  endtask

  // The write buffer takes a merge at least every second cycle, as it does
  // with both pseudo channels merging.
  task automatic drive_merge();
    merge_ready_i = merge_waited || ($urandom_range(99) < p_merge_ready);
    merge_waited  = merge_valid_o && !merge_ready_i;
    if (merge_valid_o && idle_o) fail("idle with a merge waiting");
    if (merge_valid_o && merge_ready_i) begin
      merges_seen++;
      if (merge_exp_q.size() == 0) begin
        fail("merge without a line");
      end else begin
        merge_req_t exp;
        exp = merge_exp_q.pop_front();
        if (merge_req_o !== exp) begin
          fail($sformatf(
               "merge %0h %0b %0h %0h, expected %0h %0b %0h %0h",
               merge_req_o.qidx,
               merge_req_o.scrub,
               merge_req_o.wdb_idx,
               merge_req_o.poison,
               exp.qidx,
               exp.scrub,
               exp.wdb_idx,
               exp.poison
               ));
        end
      end
    end
  endtask

  // fills and look-ups in the cycle the device burst arrives
  task automatic check_cache_reads();
    bit exp_fill;
    exp_fill = cur_ret_valid && cur_ret.live && cur_ret.fill;
    if (cbc_fill_valid_o !== exp_fill) begin
      fail(exp_fill ? "check burst not filled" : "fill without a check burst");
    end else if (exp_fill) begin
      fills_seen++;
      if (cbc_fill_idx_o != cur_ret.cidx) fail("fill cache entry");
      if (cbc_fill_data_o !== cur_ret.data) fail("fill data");
    end
    if (cur_ret_valid && cur_ret.live && !cur_ret.fill) begin
      if (cbc_look_idx_o != cur_ret.cidx || cbc_look_pos_o != cur_ret.pos) begin
        fail($sformatf(
             "look-up entry %0d byte %0d, expected %0d %0d",
             cbc_look_idx_o,
             cbc_look_pos_o,
             cur_ret.cidx,
             cur_ret.pos
             ));
      end
    end
  endtask

  // the inputs and the model still hold the values of one cycle earlier
  task automatic check_parity_status();
    if (par_err_event_o !== phy_par_err_i) fail("parity error event");
    if (mstate != M_NORMAL && !recovering_o) fail("recovering low during recovery");
    if (hold_o !== replay_active_o) fail("hold differs from the replay selection");
    if (stats_o.replay_count != 16'(replay_model)) fail("recovery count");
  endtask

  task automatic drive_device();
    phy_rvalid_i     = 1'b0;
    phy_rdata_i      = rand_burst();
    cbc_look_check_i = {$urandom()};
    cur_ret_valid    = 1'b0;
    if (dev_q.size() != 0 && dev_q[0].cycle == cyc) begin
      cur_ret       = dev_q.pop_front();
      cur_ret_valid = 1'b1;
      phy_rvalid_i  = 1'b1;
      phy_rdata_i   = cur_ret.data;
      if (!cur_ret.fill) cbc_look_check_i = cur_ret.check;
    end
  endtask

  // report of the pin cycle PAR_LAT back
  task automatic drive_parity();
    phy_par_err_i = 1'b0;
    foreach (pin_hist[i]) begin
      if (pin_hist[i].cycle + int'(par_lat_i) == cyc) phy_par_err_i = pin_hist[i].failed;
    end
    if (phy_par_err_i) par_model++;
  endtask

  // tracker readiness, drawn at random and checked against every recovery command
  task automatic drive_readiness();
    act_ok_i   = '0;
    pre_ok_i   = '0;
    rd_ok_i    = '0;
    wr_ok_i    = '0;
    refpb_ok_i = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_ok_i[b]   = $urandom_range(99) < p_ready;
      pre_ok_i[b]   = $urandom_range(99) < p_ready;
      rd_ok_i[b]    = $urandom_range(99) < p_ready;
      wr_ok_i[b]    = $urandom_range(99) < p_ready;
      refpb_ok_i[b] = $urandom_range(99) < p_ready;
    end
    prea_ok_i = $urandom_range(99) < p_ready;
    ref_ok_i  = $urandom_range(99) < p_ready;
    mrs_ok_i  = $urandom_range(99) < p_ready;
    pde_ok_i  = $urandom_range(99) < p_ready;
    pdx_ok_i  = $urandom_range(99) < p_ready;
    sre_ok_i  = $urandom_range(99) < p_ready;
    srx_ok_i  = $urandom_range(99) < p_ready;
  endtask

  function automatic bit row_ready(row_cmd_t row);
    int b;
    b = int'(row.bank) % NUM_BANKS;
    case (row.op)
      ROW_ACT:   return act_ok_i[b];
      ROW_PRE:   return pre_ok_i[b];
      ROW_PREA:  return prea_ok_i;
      ROW_REF:   return ref_ok_i;
      ROW_REFPB: return refpb_ok_i[b];
      ROW_MRS:   return mrs_ok_i;
      ROW_PDE:   return pde_ok_i;
      ROW_PDX:   return pdx_ok_i;
      ROW_SRE:   return sre_ok_i;
      ROW_SRX:   return srx_ok_i;
      default:   return 1'b1;
    endcase
  endfunction

  function automatic bit col_ready(col_issue_t col);
    int b;
    b = int'(col.bank) % NUM_BANKS;
    case (col.op)
      COL_RD, COL_RDA: return rd_ok_i[b] && rd_credit_ok_o;
      COL_WR, COL_WRA: return wr_ok_i[b];
      COL_FWD:         return fwd_credit_ok_o;
      default:         return 1'b1;
    endcase
  endfunction

  // stimulus
  function automatic int pick_live_write();
    if (wr_live.size() == 0) return -1;
    return $urandom_range(wr_live.size() - 1);
  endfunction

  // a queued write with its slot, whole words for a plain write and every byte
  // with some poisoned words after a merge
  function automatic int new_write_entry();
    int        slot;
    wr_entry_t fresh;
    slot = $urandom_range(SLOTS - 1);
    if (slot_busy[slot]) return -1;
    slot_busy[slot] = 1'b1;
    fresh.slot      = WDB_IDX_W'(slot);
    case ($urandom_range(
        9
    ))
      0: fresh.todo = 2'b01;
      1: fresh.todo = 2'b10;
      default: fresh.todo = 2'b11;
    endcase
    case ($urandom_range(
        9
    ))
      0, 1, 2: fresh.etype = ENTRY_RMW;
      3, 4: fresh.etype = ENTRY_SCRUB;
      default: fresh.etype = ENTRY_WRITE;
    endcase
    fresh.cidx      = $urandom();
    fresh.line_slot = SLOT_W'($urandom_range(DATA_SLOTS - 1));
    fresh.started   = 1'b0;
    if (fresh.etype != ENTRY_WRITE) begin
      wdb_ben_mem[slot][0] = '1;
      wdb_ben_mem[slot][1] = '1;
      for (int w = 0; w < WORDS_PER_LINE; w++) wdb_poison_mem[slot][w] = $urandom_range(3) == 0;
    end
    wr_live.push_back(fresh);
    return wr_live.size() - 1;
  endfunction

  // the expected end of a line from its two decoded halves
  function automatic line_exp_t line_end_of(burst_dec_t first, logic first_half, burst_dec_t second,
                                            bit fwd);
    line_exp_t                                    exp;
    burst_dec_t                                   h0;
    burst_dec_t                                   h1;
    logic       [WORDS_PER_LINE-1:0]              ce;
    logic       [WORDS_PER_LINE-1:0]              ue;
    logic       [WORDS_PER_LINE-1:0][CHECK_W-1:0] synd;
    h0            = first_half ? second : first;
    h1            = first_half ? first : second;
    ce            = {h1.ce, h0.ce};
    ue            = {h1.ue, h0.ue};
    synd          = {h1.synd, h0.synd};
    exp           = '0;
    exp.choice    = cyc;
    exp.rl        = rl;
    exp.qidx      = line_qidx;
    exp.rob_idx   = line_rob_idx;
    exp.data      = {h1.fixed, h0.fixed};
    exp.cidx      = line_cidx;
    exp.wdb_idx   = line_wdb_idx;
    exp.inval_pos = {line_slot[1:0], 3'b000};
    exp.result    = RD_FINAL;
    if (fwd) begin
      exp.rob = 1'b1;
      return exp;
    end
    exp.unpin = 1'b1;
    if (ue != '0 && !line_retry) begin
      exp.result = RD_RETRY;
      exp.inval  = 1'b1;
      return exp;
    end
    exp.event_valid    = (ce != '0) || (ue != '0);
    exp.event_exp      = '0;
    exp.event_exp.ce   = ce != '0;
    exp.event_exp.ue   = ue != '0;
    exp.event_exp.bank = line_bank;
    exp.event_exp.row  = line_row;
    exp.event_exp.slot = line_slot;
    for (int w = WORDS_PER_LINE - 1; w >= 0; w--) begin
      if (ce[w]) begin
        exp.event_exp.ce_word = 3'(w);
        exp.event_exp.ce_synd = synd[w];
      end
      if (ue[w]) begin
        exp.event_exp.ue_word = 3'(w);
        exp.event_exp.ue_synd = synd[w];
      end
    end
    exp.merge_req = '{
        qidx: line_qidx,
        scrub: line_etype == ENTRY_SCRUB,
        wdb_idx: line_wdb_idx,
        poison: ue,
        data: exp.data
    };
    case (line_etype)
      ENTRY_RMW: begin
        exp.merge  = 1'b1;
        exp.result = RD_MERGE;
      end
      ENTRY_SCRUB: begin
        exp.merge      = ce != '0;
        exp.scrub_free = ce == '0;
        exp.result     = (ce != '0) ? RD_MERGE : RD_FINAL;
      end
      default: begin
        exp.rob    = 1'b1;
        exp.poison = ue != '0;
      end
    endcase
    return exp;
  endfunction

  // A line is a check burst when it needs a fill, then its two data bursts.
  // Every burst of a line carries the same tag fields but for the half, and
  // a forwarded line takes both halves from one write that stays queued.
  task automatic choose_read_burst(output col_issue_t col, output dev_ret_t rd, output bit issued);
    bit         starting;
    bit         fwd;
    int         entry;
    logic       half;
    burst_dec_t dec;
    issued   = 1'b0;
    col      = '0;
    rd       = '0;
    starting = !line_open && !line_filled;
    if (starting) begin
      fwd = 1'b0;
      if ($urandom_range(99) < p_fwd && fwd_credit_ok_o) begin
        entry = pick_live_write();
        if (entry < 0) entry = new_write_entry();
        if (entry >= 0) begin
          fwd          = 1'b1;
          line_wdb_idx = wr_live[entry].slot;
        end
      end
      if (!fwd && !rd_credit_ok_o) begin
        if (check_rd_credit) fail("read credit low at RL within the sizing");
        rd_credit_low++;
        return;
      end
      line_first_fwd   = fwd;
      line_rob_idx     = next_rob_idx;
      next_rob_idx     = next_rob_idx + 1'b1;
      line_qidx        = $urandom();
      line_bank        = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
      line_row         = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
      line_slot        = SLOT_W'($urandom_range(DATA_SLOTS - 1));
      line_cidx        = $urandom();
      line_second_half = $urandom_range(99) < 80;
      line_clean       = $urandom_range(99) >= p_errors;
      line_retry       = !fwd && ($urandom_range(99) < p_retry);
      if (fwd) begin
        line_etype = ENTRY_READ;
      end else begin
        line_wdb_idx = $urandom();
        case ($urandom_range(
            9
        ))
          0, 1: line_etype = ENTRY_RMW;
          2, 3: line_etype = ENTRY_SCRUB;
          default: line_etype = ENTRY_READ;
        endcase
      end
    end else if (!line_first_fwd && !rd_credit_ok_o) begin
      if (check_rd_credit) fail("read credit low at RL within the sizing");
      rd_credit_low++;
      return;
    end

    col.bank    = line_bank;
    col.row     = line_row;
    col.qidx    = line_qidx;
    col.rob_idx = line_rob_idx;
    col.wdb_idx = line_wdb_idx;
    col.cidx    = line_cidx;
    col.etype   = line_etype;
    col.retry   = line_retry;
    col.alloc   = $urandom();
    col.first   = starting;
    issued      = 1'b1;
    read_bursts++;

    // the fill ahead of the data
    if (starting && !line_first_fwd && $urandom_range(99) < p_fill) begin
      col.op      = COL_RD;
      col.check   = 1'b1;
      col.col     = COL_W'(CHECK_COL_BASE) + COL_W'(line_slot[4:2]);
      rd          = '0;
      rd.live     = 1'b1;
      rd.fill     = 1'b1;
      rd.cidx     = line_cidx;
      rd.data     = rand_burst();
      line_filled = 1'b1;
      read_order_q.push_back(rd);
      return;
    end

    half     = line_open ? line_second_half : !line_second_half;
    col.half = half;
    col.col  = {line_slot, half};
    col.last = line_open;
    if (line_first_fwd) begin
      col.op = COL_FWD;
      dec    = forwarded_burst(wdb_data_mem[line_wdb_idx][half]);
      fwd_bursts++;
    end else begin
      col.op = (line_open && line_etype == ENTRY_READ && $urandom_range(1) == 0) ? COL_RDA : COL_RD;
      dec = make_burst(line_clean);
      rd = '0;
      rd.live = 1'b1;
      rd.data = dec.data;
      rd.cidx = line_cidx;
      rd.pos = {line_slot[1:0], half, 2'b00};
      rd.check = dec.check;
      read_order_q.push_back(rd);
    end
    if (!line_open) begin
      line_open      = 1'b1;
      line_filled    = 1'b0;
      line_first_dec = dec;
      if (line_first_fwd) slot_fwd_open[line_wdb_idx] = 1'b1;
    end else begin
      line_open = 1'b0;
      if (line_first_fwd) slot_fwd_open[line_wdb_idx] = 1'b0;
      line_q.push_back(line_end_of(line_first_dec, !half, dec, line_first_fwd));
    end
  endtask

  // a write-back is one WR of a check column with the cache's data and mask
  task automatic choose_write_burst(output col_issue_t col, output bit issued);
    int   entry;
    logic half;
    issued = 1'b0;
    col    = '0;
    if ($urandom_range(99) < p_writeback) begin
      col.op    = COL_WR;
      col.check = 1'b1;
      col.first = 1'b1;
      col.last  = 1'b1;
      col.etype = ENTRY_CHECK_WB;
      col.col   = COL_W'(CHECK_COL_BASE) + COL_W'($urandom_range(DATA_SLOTS / 4 - 1));
      col.bank  = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
      col.row   = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
      col.cidx  = $urandom();
      col.qidx  = $urandom();
      writebacks++;
      wb_open++;
      issued = 1'b1;
      return;
    end
    if (wr_live.size() < MAX_LIVE_WRITES && $urandom_range(3) == 0) void'(new_write_entry());
    entry = pick_live_write();
    if (entry < 0) return;
    half = wr_live[entry].todo[0] ? 1'b0 : 1'b1;
    if (wr_live[entry].todo == 2'b11 && $urandom_range(4) == 0) half = 1'b1;
    // a write with a forwarded line open stays queued until the line is done
    if (slot_fwd_open[wr_live[entry].slot] && wr_live[entry].todo != 2'b11) return;
    wr_live[entry].todo[half] = 1'b0;
    col.op                    = ($urandom_range(1) == 0) ? COL_WR : COL_WRA;
    col.bank                  = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
    col.row                   = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
    col.col                   = {wr_live[entry].line_slot, half};
    col.qidx                  = $urandom();
    col.rob_idx               = $urandom();
    col.wdb_idx               = wr_live[entry].slot;
    col.cidx                  = wr_live[entry].cidx;
    col.etype                 = wr_live[entry].etype;
    col.alloc                 = $urandom();
    col.first                 = !wr_live[entry].started;
    col.half                  = half;
    col.last                  = (wr_live[entry].todo == 2'b00);
    wr_live[entry].started    = 1'b1;
    if (col.last) begin
      slot_done[wr_live[entry].slot] = 1'b1;
      wr_live.delete(entry);
    end
    write_bursts++;
    issued = 1'b1;
  endtask

  function automatic row_cmd_t random_row(bit idle);
    row_cmd_t row;
    row      = '0;
    row.op   = row_op_e'($urandom_range(power_ops ? int'(ROW_SRX) : int'(ROW_MRS)));
    row.bank = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
    row.row  = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
    if (idle || $urandom_range(2) == 0) row.op = ROW_NOP;
    if (row.op inside {ROW_NOP, ROW_PREA, ROW_REF, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}) begin
      row.bank = '0;
      row.row  = '0;
    end
    if (row.op inside {ROW_PRE, ROW_REFPB}) row.row = '0;
    if (row.op == ROW_MRS) row.row = MAX_ROW_W'(row.row[7:0]);
    return row;
  endfunction

  // the scheduler stands still while the port holds it, and the command mux passes the
  // port's recovery and replay commands
  task automatic drive_commands(bit idle);
    port_exp_t  exp;
    row_cmd_t   row;
    col_issue_t col;
    dev_ret_t   rd;
    bit         issued;

    drive_readiness();
    #0.1;
    if (replay_active_o) begin
      row_cmd_i   = replay_row_cmd_o;
      col_issue_i = replay_col_issue_o;
      if (!row_ready(replay_row_cmd_o)) fail("recovery row command without the tracker's leave");
      if (!col_ready(replay_col_issue_o)) fail("replayed column command without readiness");
      if (replay_row_cmd_o.op == ROW_PDE) tracker_pd = 1'b1;
      if (replay_row_cmd_o.op == ROW_PDX) tracker_pd = 1'b0;
      if (replay_row_cmd_o.op == ROW_SRE) tracker_sr = 1'b1;
      if (replay_row_cmd_o.op == ROW_SRX) tracker_sr = 1'b0;
      if (!fwd_credit_ok_o) fwd_credit_low++;
      return;
    end
    if (hold_o) fail("hold without the replay selection");

    // row command
    if (script_q.size() != 0 && !idle) row = script_q.pop_front();
    else row = random_row(idle || script_q.size() != 0);
    if (row.op == ROW_PDE) tracker_pd = 1'b1;
    if (row.op == ROW_PDX) tracker_pd = 1'b0;
    if (row.op == ROW_SRE) tracker_sr = 1'b1;
    if (row.op == ROW_SRX) tracker_sr = 1'b0;

    // column command
    col    = '0;
    rd     = '0;
    issued = 1'b0;
    // an open line is finished even when idle
    if (!idle || line_open || line_filled) begin
      if (line_open || line_filled || $urandom_range(99) < p_line) begin
        choose_read_burst(col, rd, issued);
      end
      if (!issued && !line_open && !line_filled && $urandom_range(99) < p_write) begin
        choose_write_burst(col, issued);
      end else if (!issued && (line_open || line_filled) && !idle && $urandom_range(
              99
          ) < p_write / 2) begin
        choose_write_burst(col, issued);
      end
    end
    if (!issued) begin
      col = '0;
      if ($urandom_range(3) == 0) begin
        col.bank    = $urandom();
        col.col     = $urandom();
        col.wdb_idx = $urandom();
      end
    end

    row_cmd_i       = row;
    col_issue_i     = col;

    // expected port records
    exp.cycle       = cyc;
    exp.cmd         = '0;
    exp.cmd.id      = next_id++;
    exp.cmd.row     = row;
    exp.cmd.col     = col;
    exp.cmd.pin_row = pin_row_of(row);
    exp.cmd.rdata   = rd.data;
    exp.cmd.rfill   = rd.fill;
    exp.cmd.rcidx   = rd.cidx;
    exp.cmd.rpos    = rd.pos;
    exp.cmd.rcheck  = rd.check;
    if (row.op == ROW_NOP) exp.cmd.row = '0;
    if (col.op == COL_NOP) exp.cmd.col = '0;
    if (col.op inside {COL_RD, COL_RDA, COL_WR, COL_WRA}) begin
      exp.cmd.pin_col.op   = col.op;
      exp.cmd.pin_col.bank = col.bank;
      exp.cmd.pin_col.col  = col.col;
      exp.cmd.pin_col.par  = ref_col_par(exp.cmd.pin_col);
    end
    if (is_write(col.op) && col.check) begin
      exp.cmd.wdata = wb_data_mem[col.cidx];
      exp.cmd.wben  = wb_ben_mem[col.cidx];
    end else if (is_write(col.op)) begin
      logic [WORDS_PER_BURST-1:0] poison;
      exp.cmd.wdata     = wdb_data_mem[col.wdb_idx][col.half];
      exp.cmd.wben      = wdb_ben_mem[col.wdb_idx][col.half];
      poison            = wdb_poison_mem[col.wdb_idx][WORDS_PER_BURST*col.half+:WORDS_PER_BURST];
      exp.cmd.dep_valid = 1'b1;
      exp.cmd.dep_idx   = col.cidx;
      exp.cmd.dep_pos   = {col.col[2:1], col.half, 2'b00};
      exp.cmd.dep_unpin = col.last;
      for (int w = 0; w < WORDS_PER_BURST; w++) begin
        exp.cmd.dep_word[w] = &exp.cmd.wben[8*w+:8];
        exp.cmd.dep_check[w] = encode(exp.cmd.wdata[WORD_W*w+:WORD_W]) ^
            (poison[w] ? 8'hFF : 8'h00);
        if (!exp.cmd.dep_word[w]) exp.cmd.dep_check[w] = '0;
        if (poison[w] && exp.cmd.dep_word[w]) poisoned_deposits++;
      end
    end
    if (is_write(col.op)) begin
      for (int i = 0; i < BURST_BYTES; i++) begin
        if (!exp.cmd.wben[i]) exp.cmd.wdata[i*8+:8] = '0;
      end
    end
    port_q.push_back(exp);

    if (!fwd_credit_ok_o) fwd_credit_low++;
  endtask

  // one cycle of the testbench, at the falling edge
  task automatic step(bit idle);
    @(negedge clk_i);
    check_parity_status();
    check_report();
    check_port();
    check_lines();
    drive_merge();
    drive_device();
    drive_parity();
    par_clear_i = clear_request;
    if (clear_request) clear_expected = 1'b1;
    clear_request = 1'b0;
    drive_commands(idle);
    check_cache_reads();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step(1'b0);
  endtask

  function automatic bit quiet();
    if (loose) begin
      foreach (pin_hist[i]) if (pin_hist[i].failed) return 1'b0;
      foreach (slot_done[i]) if (slot_done[i]) return 1'b0;
      return line_q.size() == 0 && !line_open && !line_filled && idle_o && !recovering_o &&
          read_order_q.size() == 0 && merge_exp_q.size() == 0;
    end
    foreach (pin_hist[i]) if (pin_hist[i].failed) return 1'b0;
    foreach (port_q[i])
    if (port_q[i].cmd.row.op != ROW_NOP || port_q[i].cmd.col.op != COL_NOP) return 1'b0;
    return mstate == M_NORMAL && unacked.size() == 0 && !line_open && !line_filled &&
        arm_q.size() == 0;
  endfunction

  task automatic drain();
    int limit;
    limit = 0;
    while (!quiet() && limit < 20000) begin
      step(1'b1);
      limit++;
    end
    if (!quiet()) fail($sformatf("no quiet state after a drain of %0d cycles", limit));
    repeat (rl + 12) step(1'b1);
    if (line_open || line_filled) fail("drain with a line open");
    if (merge_exp_q.size() != 0) fail("merges still expected after drain");
    if (wb_open != 0) fail($sformatf("%0d write-backs never acknowledged", wb_open));
    if (line_q.size() != 0) fail("lines still expected after drain");
    if (dev_q.size() != 0) fail("device reads still pending");
    if (!idle_o) fail("port not idle after drain");
    if (recovering_o) fail("recovering after drain");
    if (!dev_listening) fail("device still ignoring commands after drain");
  endtask

  // the statistics counters wrap
  task automatic check_stats(string where);
    if (stats_o.act_count != 32'(act_model)) begin
      fail($sformatf("%s: ACT count %0d, expected %0d", where, stats_o.act_count, 32'(act_model)));
    end
    if (stats_o.rd_count != 32'(rd_model)) begin
      fail($sformatf("%s: read count %0d, expected %0d", where, stats_o.rd_count, 32'(rd_model)));
    end
    if (stats_o.wr_count != 32'(wr_model)) begin
      fail($sformatf("%s: write count %0d, expected %0d", where, stats_o.wr_count, 32'(wr_model)));
    end
    if (stats_o.par_err_count != 16'(par_model)) begin
      fail($sformatf(
           "%s: parity count %0d, expected %0d", where, stats_o.par_err_count, 16'(par_model)));
    end
    if (stats_o.stray_rd_count != 16'(stray_model)) begin
      fail($sformatf(
           "%s: stray read count %0d, expected %0d", where, stats_o.stray_rd_count, 16'(stray_model)
           ));
    end
    if (stats_o.replay_count != 16'(replay_model)) begin
      fail($sformatf(
           "%s: recovery count %0d, expected %0d", where, stats_o.replay_count, 16'(replay_model)));
    end
  endtask

  // idle defaults before the first step
  task automatic drive_idle();
    row_cmd_i        = '0;
    col_issue_i      = '0;
    phy_rvalid_i     = 1'b0;
    phy_rdata_i      = '0;
    phy_par_err_i    = 1'b0;
    par_clear_i      = 1'b0;
    merge_ready_i    = 1'b0;
    cbc_look_check_i = '0;
    p_ready          = 100;
    drive_readiness();
  endtask

  task automatic apply_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    reset_models();
    repeat (3) @(negedge clk_i);
    if (phy_row_cmd_o != '0 || phy_col_cmd_o != '0) fail("records not NOP in reset");
    if (phy_wdata_o != '0 || phy_wben_o != '0) fail("write data not zero in reset");
    if (rob_line_valid_o || wdb_free_valid_o || par_err_event_o || phy_par_clear_o ||
        rd_done_valid_o || merge_valid_o || ecc_event_valid_o || wdb_scrub_free_valid_o ||
        cbc_dep_valid_o || cbc_fill_valid_o || cbc_unpin_valid_o || cbc_inval_valid_o ||
        cbc_wb_ack_valid_o || cbc_wb_rd_en_o) begin
      fail("pulse in reset");
    end
    if (hold_o || recovering_o || replay_active_o || !idle_o) fail("recovery state in reset");
    if (!rd_credit_ok_o || !fwd_credit_ok_o) fail("credits low in reset");
    if (stats_o != '0) fail("counters not cleared by reset");
    rst_ni  = 1'b1;
    p_ready = 80;
  endtask

  // Reset the controller while the PHY keeps returning the bursts of reads
  // issued count_before the reset. They come back at their old spacing, and every
  // one must be dropped and counted without producing a line.
  task automatic reset_with_reads_in_flight();
    dev_ret_t stale  [$];
    int       base;
    int       waited;
    // at a short RL a read is in flight only in a few cycles after its choice
    waited = 0;
    while (dev_q.size() == 0 && waited < 100) begin
      step(1'b0);
      waited++;
    end
    stale = dev_q;
    base  = cyc;
    apply_reset();
    foreach (stale[i]) begin
      dev_ret_t ret;
      ret       = stale[i];
      ret.cycle = cyc + 2 + (stale[i].cycle - base);
      ret.live  = 1'b0;
      dev_q.push_back(ret);
      stray_model++;
    end
    while (dev_q.size() != 0) step(1'b1);
    if (stray_model == 0) fail("no read data in flight at the reset");
    repeat (4) step(1'b1);
    check_stats("stray data");
    // stray data without any read in flight at all
    repeat (3) begin
      dev_ret_t ret;
      ret       = '0;
      ret.cycle = cyc + 2;
      ret.data  = rand_burst();
      dev_q.push_back(ret);
      stray_model++;
      step(1'b1);
      step(1'b1);
    end
    repeat (4) step(1'b1);
    check_stats("stray data, idle");
  endtask

  // counters near the top, loaded through the hierarchy
  task automatic preload_counters();
    step(1'b1);
    force dut.act_count_q = 32'hFFFF_FFFD;
    force dut.rd_count_q = 32'hFFFF_FFFD;
    force dut.wr_count_q = 32'hFFFF_FFFD;
    force dut.par_err_count_q = 16'hFFFD;
    force dut.u_replay.replay_count_q = 16'hFFFE;
    replay_model = 64'hFFFE;
    step(1'b1);
    release dut.act_count_q;
    release dut.rd_count_q;
    release dut.wr_count_q;
    release dut.par_err_count_q;
    release dut.u_replay.replay_count_q;
    act_model    = 64'hFFFF_FFFD;
    rd_model     = 64'hFFFF_FFFD;
    wr_model     = 64'hFFFF_FFFD;
    par_model    = 64'hFFFD;
    replay_model = 64'hFFFE;
  endtask

  // parity errors on the cycles that carry the given commands, in turn, then recovery to
  // the end; wait cycles pass between the first error and the second
  task automatic error_on(arm_e kinds[$], int unsigned op, int wait_cycles, string what);
    int limit;
    int count_before;
    bit waited;
    count_before = recoveries_seen;
    arm_q        = kinds;
    arm_op       = op;
    arm_wait     = 0;
    limit        = 0;
    waited       = 1'b0;
    while (arm_q.size() != 0 && limit < 5000) begin
      step(1'b0);
      if (!waited && arm_q.size() < kinds.size()) begin
        arm_wait = wait_cycles;
        waited   = 1'b1;
      end
      limit++;
    end
    if (arm_q.size() != 0) begin
      fail($sformatf("%s: no cycle to fail in %0d cycles", what, limit));
      arm_q.delete();
    end
    drain();
    if (recoveries_seen == count_before) fail($sformatf("%s: no recovery", what));
    check_stats(what);
  endtask

  // a script of row commands, one a cycle, with a failure on the given one
  task automatic power_case(row_cmd_t steps[$], int fail_at, string what);
    int count_before;
    count_before = recoveries_seen;
    foreach (steps[i]) begin
      if (i == fail_at) begin
        arm_q.push_back(ARM_ROW_OP);
        arm_op = int'(steps[i].op);
      end
      script_q.push_back(steps[i]);
      while (script_q.size() != 0) step(1'b0);
      // the report of a failing step comes while the scheduler is idle
      repeat (PORT_LAT + int'(par_lat_i) + 4) step(1'b1);
    end
    drain();
    if (recoveries_seen == count_before) fail($sformatf("%s: no recovery", what));
    check_stats(what);
  endtask

  function automatic row_cmd_t row_of(row_op_e op, int bank = 0, int row = 0);
    row_cmd_t cmd;
    cmd      = '0;
    cmd.op   = op;
    cmd.bank = MAX_BANK_W'(bank);
    cmd.row  = MAX_ROW_W'(row);
    return cmd;
  endfunction

  initial begin
    int       seed_rl;
    int       window_bursts;
    int       saturated_cycles;
    row_cmd_t steps            [$];

    void'($value$plusargs("debug_from=%d", debug_from));
    if (!$value$plusargs("rl=%d", seed_rl)) seed_rl = $urandom_range(RL_MAX, 1);
    h_col = bhm_ecc_ref_pkg::hsiao_columns;
    if (h_col[0] != 8'b0000_0111 || h_col[1] != 8'b0000_1011 || h_col[5] != 8'b1000_0011 ||
        h_col[6] != 8'b0000_1101 || h_col[55] != 8'b1110_0000 || h_col[63] != 8'b1000_1111) begin
      fail("code columns differ from the examples of the code's definition");
    end
    rl              = seed_rl;
    par_lat_i       = 4'd4;
    p_line          = 40;
    p_write         = 40;
    p_fwd           = 30;
    p_par_err       = 0;
    p_fill          = 30;
    p_errors        = 40;
    p_retry         = 25;
    p_writeback     = 10;
    p_merge_ready   = 60;
    power_ops       = 1'b1;
    check_rd_credit = 1'b0;
    check_latency   = 1'b1;
    rd_credit_low   = 0;
    fwd_credit_low  = 0;
    max_line_lat    = 0;
    next_id         = 0;
    drive_idle();
    apply_reset();

    // random mix
    $display("random mix at RL %0d", rl);
    run(20000);
    drain();
    check_stats("random mix");

    // a clear requested by initialization passes straight through
    clear_request = 1'b1;
    repeat (3) step(1'b1);
    if (clear_expected) fail("requested clear not seen on the pins");
    drain();

    // reset with traffic in flight, the PHY is reset with the controller
    run(500);
    apply_reset();
    run(5000);
    drain();
    check_stats("after reset");

    // reset with reads in flight, the PHY keeps running
    p_line  = 100;
    p_write = 20;
    run(300);
    reset_with_reads_in_flight();
    p_line  = 40;
    p_write = 40;
    run(3000);
    drain();
    check_stats("after stray data");

    // read stream at the largest RL the tag fifo is sized for
    rl              = RL_MAX;
    p_line          = 100;
    p_write         = 0;
    p_fwd           = 0;
    check_rd_credit = 1'b1;
    window_bursts   = read_bursts;
    run(3000);
    if (read_bursts - window_bursts < 2990) fail("read stream did not reach one burst per cycle");
    check_rd_credit = 1'b0;
    drain();
    check_stats("read stream");

    // pipeline deeper than the sizing: credits must throttle without loss
    rl            = RL_DEEP;
    p_fwd         = 30;
    p_write       = 20;
    rd_credit_low = 0;
    run(500);
    window_bursts = read_bursts;
    run(3000);
    saturated_cycles = 3000;
    if (rd_credit_low == 0) fail("read credit never throttled at deep RL");
    if ((read_bursts - window_bursts) * (RL_DEEP + LINE_LAT) < saturated_cycles * (RL_MAX + 2)) begin
      fail($sformatf(
           "deep RL throughput %0d bursts in %0d cycles",
           read_bursts - window_bursts,
           saturated_cycles
           ));
    end
    drain();
    check_stats("deep pipeline");

    // forwards piled up behind long reads
    rl             = RL_MAX;
    p_line         = 100;
    p_fwd          = 90;
    p_write        = 60;
    fwd_credit_low = 0;
    run(4000);
    if (fwd_credit_low == 0) fail("forward credit never throttled");
    drain();
    check_stats("forward pile-up");

    // Parity errors and replay. The model maps every unacknowledged cycle to a pin
    // cycle, so forwarded reads, which leave none, are not chosen from here on, and
    // power commands come only from the scripts.
    apply_reset();
    rl            = seed_rl;
    p_fwd         = 0;
    p_line        = 40;
    p_write       = 40;
    power_ops     = 1'b0;
    check_latency = 1'b0;
    p_ready       = 70;
    p_par_err     = 5;
    $display("random parity errors at RL %0d", rl);
    run(20000);
    p_par_err = 0;
    drain();
    check_stats("random parity errors");

    // an error on each kind of command
    for (int op = int'(ROW_ACT); op <= int'(ROW_MRS); op++) begin
      error_on('{ARM_ROW_OP}, op, 0, $sformatf("error on row op %0d", op));
    end
    for (int op = int'(COL_RD); op <= int'(COL_WRA); op++) begin
      error_on('{ARM_COL_OP}, op, 0, $sformatf("error on column op %0d", op));
    end

    // a second error on the recovery's PREA, on a recovery ACT and on a replayed write
    error_on('{ARM_ANY_ACTIVE, ARM_REC_PREA}, 0, 0, "error on the recovery PREA");
    for (int i = 0; i < 10; i++) begin
      for (int b = 0; b < 3; b++) script_q.push_back(row_of(ROW_ACT, 4 * b + i % 4, 100 * i + b));
      while (script_q.size() != 0) step(1'b0);
      repeat (PORT_LAT + int'(par_lat_i) + 2) step(1'b1);
      error_on('{ARM_ANY_ACTIVE, ARM_REC_ACT}, 0, 0, "error on a recovery ACT");
    end
    p_write = 80;
    for (int i = 0; i < 10; i++) begin
      error_on('{ARM_COL_OP, ARM_REPLAY_WRITE}, int'(COL_WR), 0, "error on a replayed write");
    end
    p_write = 40;

    // errors inside the report latency of an earlier one
    for (int after = 0; after <= int'(par_lat_i); after++) begin
      error_on('{ARM_ANY_ACTIVE, ARM_ANY_ACTIVE}, 0, after, $sformatf(
               "second error %0d cycles on", after));
    end

    // reads in flight at the error, at the longest RL
    rl     = RL_MAX;
    p_line = 100;
    for (int i = 0; i < 20; i++) error_on('{ARM_COL_OP}, int'(COL_RD), 0, "reads in flight");
    rl      = seed_rl;
    p_line  = 40;

    // power commands: an ignored PDE or SRE leaves the tracker in low power, and an
    // ignored exit leaves the device there
    p_line  = 0;
    p_write = 0;
    steps   = '{row_of(ROW_ACT, 3, 77), row_of(ROW_PDE), row_of(ROW_PDX), row_of(ROW_ACT, 5, 9)};
    power_case(steps, 1, "error on PDE");
    steps = '{row_of(ROW_ACT, 4, 12), row_of(ROW_PDE), row_of(ROW_PDX), row_of(ROW_PRE, 4)};
    power_case(steps, 2, "error on PDX");
    steps = '{row_of(ROW_PREA), row_of(ROW_SRE), row_of(ROW_SRX), row_of(ROW_ACT, 1, 5)};
    power_case(steps, 1, "error on SRE");
    steps = '{row_of(ROW_PREA), row_of(ROW_SRE), row_of(ROW_SRX), row_of(ROW_ACT, 2, 6)};
    power_case(steps, 2, "error on SRX");
    p_line  = 40;
    p_write = 40;

    // PAR_LAT at both ends
    for (int lat = 1; lat <= int'(PAR_LAT_MAX); lat += int'(PAR_LAT_MAX) - 1) begin
      par_lat_i = 4'(lat);
      repeat (PAR_LAT_MAX + 2) step(1'b1);
      p_par_err = 5;
      run(5000);
      p_par_err = 0;
      drain();
      check_stats($sformatf("PAR_LAT %0d", lat));
    end
    par_lat_i = 4'd4;

    // counters wrap, with an error in every cycle for a while
    p_line    = 50;
    p_write   = 50;
    preload_counters();
    p_par_err = 1000;
    run(200);
    p_par_err = 0;
    drain();
    check_stats("wrap");

    // Forwarded reads with parity errors. A cycle with only a forwarded burst leaves
    // the pins empty, so the pin records of recovery are not followed here. Lines,
    // their data and order, device reads executed once each and slot frees are.
    apply_reset();
    loose         = 1'b1;
    p_fwd         = 50;
    p_line        = 60;
    p_write       = 60;
    check_latency = 1'b0;
    p_par_err     = 20;
    $display("forwarded reads with parity errors");
    run(20000);
    p_par_err = 0;
    drain();
    if (read_order_q.size() != 0) fail("device reads chosen but never executed");
    check_stats("forwarded reads with parity errors");
    loose = 1'b0;

    $display("FIGURE read_bursts %0d fwd_bursts %0d write_bursts %0d lines %0d frees %0d",
             read_bursts, fwd_bursts, write_bursts, lines_seen, frees_seen);
    $display("FIGURE max_line_latency_beyond_rl %0d rd_credit_low %0d fwd_credit_low %0d",
             max_line_lat, rd_credit_low, fwd_credit_low);
    $display("FIGURE recoveries %0d replayed_cycles %0d replayed_writes %0d reads_dropped %0d",
             recoveries_seen, replayed_cycles, replayed_writes, reads_dropped);
    $display("FIGURE second_errors %0d replayed_exits %0d recovery_exits %0d", second_errors,
             exits_replayed, wakes_seen);
    $display("FIGURE fills %0d ce_lines %0d ue_lines %0d retries %0d merges %0d scrub_frees %0d",
             fills_seen, ce_lines, ue_lines, retries_seen, merges_seen, scrub_frees);
    $display("FIGURE deposits %0d poisoned_deposits %0d replayed_deposits %0d writebacks %0d",
             deposits_seen, poisoned_deposits, replayed_deposits, writebacks);
    $display("FIGURE replayed_writebacks %0d", replayed_writebacks);
    if (fills_seen < 200 || ce_lines < 200 || ue_lines < 50 || retries_seen < 50 ||
        merges_seen < 200 || scrub_frees < 20 || deposits_seen < 1000 || poisoned_deposits < 50 ||
        replayed_deposits < 20 || wb_acks < 100 || replayed_writebacks < 5) begin
      fail("decode, cache or merge cases not reached");
    end
    if (errors == 0 && lines_seen > 1000 && frees_seen > 100 && recoveries_seen > 100 &&
        replayed_writes > 20 && second_errors >= 20 && exits_replayed >= 2 && wakes_seen >= 2) begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
