`include "bhm_assert.svh"

module tb_retention_ctrl;
  timeunit 1ns; timeprecision 1ps;

  import bhm_pkg::*;

  localparam int COUNT_MAX = 65535;
  localparam int MAX_ERRORS = 50;

  // cycle watchdog: a passing run takes about 205,000 cycles
  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // stimulus
  cfg_ret_t                    cfg;
  logic                        clear;
  logic        [         15:0] trefi;
  logic        [          1:0] temp_shift;
  logic                        init_done;
  logic        [   NUM_PC-1:0] crc_err;
  logic        [   NUM_PC-1:0] seq_gap;
  logic        [   NUM_PC-1:0] frame_overflow;
  logic        [   NUM_PC-1:0] missed;
  logic        [   NUM_PC-1:0] busy_timeout;
  logic        [   NUM_PC-1:0] stray_frame;
  logic                        mrs_done;
  logic        [   NUM_PC-1:0] push_ready;
  logic                        win_en;
  logic                        win_we;
  logic        [WRT_IDX_W-1:0] win_idx;
  wrt_entry_t                  win_wdata;

  // design outputs
  ret_mode_e                   mode;
  logic                        rate_boost;
  logic                        mrs_valid;
  logic        [          7:0] mrs_value;
  ret_status_t                 status;
  logic                        fallback_event;
  wrt_entry_t                  win_rdata;
  logic        [   NUM_PC-1:0] push_valid;
  weak_row_t                   push_row;
  logic                        wheel_overflow;
  logic                        wheel_revolution;
  logic                        wake;

  bhm_wrt u_wrt (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_i        (mode == RET_TABLE),
      .slot_period_i(cfg.slot_period),
      .table_len_i  (cfg.table_len),
      .temp_shift_i (temp_shift),
      .win_en_i     (win_en),
      .win_we_i     (win_we),
      .win_idx_i    (win_idx),
      .win_wdata_i  (win_wdata),
      .win_rdata_o  (win_rdata),
      .push_valid_o (push_valid),
      .push_row_o   (push_row),
      .push_ready_i (push_ready),
      .overflow_o   (wheel_overflow),
      .revolution_o (wheel_revolution),
      .wake_o       (wake)
  );

  bhm_ret_ctrl u_ctrl (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .clear_i           (clear),
      .trefi_i           (trefi),
      .temp_shift_i      (temp_shift),
      .init_done_i       (init_done),
      .crc_err_i         (crc_err),
      .seq_gap_i         (seq_gap),
      .overflow_i        (frame_overflow),
      .missed_i          (missed),
      .busy_timeout_i    (busy_timeout),
      .stray_frame_i     (stray_frame),
      .wheel_overflow_i  (wheel_overflow),
      .wheel_revolution_i(wheel_revolution),
      .mode_o            (mode),
      .rate_boost_o      (rate_boost),
      .mrs_valid_o       (mrs_valid),
      .mrs_value_o       (mrs_value),
      .mrs_done_i        (mrs_done),
      .status_o          (status),
      .fallback_event_o  (fallback_event)
  );

  int cyc = 0;
  int errors = 0;

  always @(posedge clk) cyc <= cyc + 1;

  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cyc);
  end

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) $error("cycle %0d: %s", cyc, message);
    if (errors == MAX_ERRORS) begin
      $display("tb_retention_ctrl: FAILED, stopped after %0d errors", errors);
      $finish;
    end
  endtask

  task automatic need(bit condition, string what);
    if (!condition) fail($sformatf("not exercised: %s", what));
  endtask

  function automatic int ones(logic [NUM_PC-1:0] bits);
    int total = 0;
    for (int pc = 0; pc < NUM_PC; pc++) total += int'(bits[pc]);
    return total;
  endfunction

  // reference model of the table, the wheel and the control

  typedef enum int {
    PHASE_IDLE,
    PHASE_DRAIN,
    PHASE_MRS,
    PHASE_SETTLE
  } phase_e;

  wrt_entry_t table_model       [WRT_DEPTH];

  // control
  phase_e     m_phase;
  ret_mode_e  m_mode;
  ret_mode_e  m_target;
  int         m_change_left;
  bit         m_fallback;
  int         m_clean;
  int         m_fallback_left;
  bit         m_fallback_event;
  bit         m_boost;
  ret_cause_e m_first;
  int         m_crc;
  int         m_seq;
  int         m_overflow;
  int         m_missed;
  int         m_busy;
  int         m_stray;

  // wheel
  bit         w_running;
  int         w_slot;
  int         w_left;
  int         w_ptr;
  bit         w_late;
  bit         w_overflow_next;
  bit         w_revolution_next;

  // window read in flight
  bit         rd_pending;
  int         rd_index;

  // what was seen, for the coverage checks
  int         seen_push;
  int         seen_stall;
  int         seen_overflow;
  int         seen_revolution;
  int         seen_fallback;
  int         seen_exit;
  int         seen_mrs;
  int         mode_changes      [        4] [4];

  function automatic int sweep_cycles();
    int intervals;
    int interval;
    intervals = (cfg.sweep_intervals == 0) ? 1 : int'(cfg.sweep_intervals);
    interval  = int'(trefi) >> (int'(temp_shift) + 2);
    if (interval < 1) interval = 1;
    return intervals * interval;
  endfunction

  function automatic int slot_cycles();
    int period;
    period = int'(cfg.slot_period) >> int'(temp_shift);
    return (period < 1) ? 1 : period;
  endfunction

  // a sweep ends after its length in cycles with initialization done, counted from the
  // cycle after its start
  function automatic bit sweep_step(inout int left);
    if (!init_done) return 1'b0;
    left--;
    if (left == 0) begin
      left = sweep_cycles();
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_reset();
    m_phase = PHASE_IDLE;
    m_mode = RET_NONE;
    m_target = RET_NONE;
    m_change_left = 1;
    m_fallback = 1'b0;
    m_clean = 0;
    m_fallback_left = 1;
    m_fallback_event = 1'b0;
    m_boost = 1'b0;
    m_first = CAUSE_NONE;
    m_crc = 0;
    m_seq = 0;
    m_overflow = 0;
    m_missed = 0;
    m_busy = 0;
    m_stray = 0;
    w_running = 1'b0;
    w_slot = 0;
    w_left = 0;
    w_ptr = 0;
    w_late = 1'b0;
    w_overflow_next = 1'b0;
    w_revolution_next = 1'b0;
    rd_pending = 1'b0;
  endtask

  function automatic int saturate(int count);
    return (count > COUNT_MAX) ? COUNT_MAX : count;
  endfunction

  // compare the outputs of this cycle with the model, then advance the model by one edge
  task automatic model_cycle();
    bit run;
    bit exp_wake;
    logic [NUM_PC-1:0] exp_push;
    weak_row_t exp_row;
    bit exp_overflow;
    bit exp_revolution;
    ret_status_t exp_status;
    bit in_msg;
    int crc_n;
    int seq_n;
    int overflow_n;
    int missed_n;
    int busy_n;
    int stray_n;
    bit any_cause;
    ret_cause_e lowest;
    bit fallback_end;
    bit change_end;
    bit settle_end;

    // wheel outputs
    run = (m_mode == RET_TABLE);
    exp_wake = 1'b0;
    exp_push = '0;
    exp_row = '0;
    exp_overflow = w_overflow_next;
    exp_revolution = w_revolution_next;
    w_overflow_next = 1'b0;
    w_revolution_next = 1'b0;
    if (run && w_running) begin
      if (w_late) w_overflow_next = 1'b1;
      w_late = 1'b0;
      if (w_ptr < int'(cfg.table_len) && int'(table_model[w_ptr].slot) <= w_slot) begin
        exp_wake = 1'b1;
        if (push_ready[table_model[w_ptr].pc]) begin
          exp_push[table_model[w_ptr].pc] = 1'b1;
          exp_row = '{bank: table_model[w_ptr].bank, row: table_model[w_ptr].row};
          w_ptr++;
          seen_push++;
        end else begin
          seen_stall++;
        end
      end
      w_left--;
      if (w_left == 0) begin
        w_left = slot_cycles();
        if (w_slot == WHEEL_SLOTS - 1) begin
          w_revolution_next = 1'b1;
          w_late = w_ptr < int'(cfg.table_len);
          w_slot = 0;
          w_ptr = 0;
        end else begin
          w_slot++;
          w_late = w_ptr < int'(cfg.table_len) && int'(table_model[w_ptr].slot) < w_slot;
        end
      end
    end else if (run) begin
      w_slot = 0;
      w_ptr  = 0;
      w_left = slot_cycles();
      w_late = 1'b0;
    end else begin
      w_late = 1'b0;
    end
    w_running = run;

    if (push_valid !== exp_push)
      fail($sformatf(
           "push valid %b, model %b (entry %0d, slot %0d)", push_valid, exp_push, w_ptr, w_slot));
    else if (exp_push != '0 && push_row !== exp_row)
      fail($sformatf(
           "push row %0d/%0d, model %0d/%0d", push_row.bank, push_row.row, exp_row.bank, exp_row.row
           ));
    if (wake !== exp_wake) fail($sformatf("wake %b, model %b", wake, exp_wake));
    if (wheel_overflow !== exp_overflow)
      fail($sformatf("wheel overflow %b, model %b", wheel_overflow, exp_overflow));
    if (wheel_revolution !== exp_revolution)
      fail($sformatf("revolution %b, model %b", wheel_revolution, exp_revolution));
    if (exp_overflow) seen_overflow++;
    if (exp_revolution) seen_revolution++;

    // window read data, one cycle after the read
    if (rd_pending && win_rdata !== table_model[rd_index])
      fail($sformatf(
           "table entry %0d reads %h, model %h", rd_index, win_rdata, table_model[rd_index]));
    rd_pending = 1'b0;
    if (win_en && !win_we) begin
      rd_pending = 1'b1;
      rd_index   = int'(win_idx);
    end
    if (win_en && win_we) table_model[win_idx] = win_wdata;

    // control outputs
    exp_status = '0;
    exp_status.fallback = m_fallback;
    exp_status.mode = m_mode;
    exp_status.changing = (m_phase != PHASE_IDLE) || (cfg.mode != m_mode);
    exp_status.first_cause = m_first;
    exp_status.crc_count = 16'(m_crc);
    exp_status.seq_gap_count = 16'(m_seq);
    exp_status.overflow_count = 16'(m_overflow);
    exp_status.missed_count = 16'(m_missed);
    exp_status.busy_timeout_count = 16'(m_busy);
    exp_status.stray_frame_count = 16'(m_stray);
    if (status !== exp_status)
      fail($sformatf(
           "status fb %b mode %0d chg %b first %0d counts %0d %0d %0d %0d %0d %0d, model fb %b mode %0d chg %b first %0d counts %0d %0d %0d %0d %0d %0d",
           status.fallback,
           status.mode,
           status.changing,
           status.first_cause,
           status.crc_count,
           status.seq_gap_count,
           status.overflow_count,
           status.missed_count,
           status.busy_timeout_count,
           status.stray_frame_count,
           exp_status.fallback,
           exp_status.mode,
           exp_status.changing,
           exp_status.first_cause,
           m_crc,
           m_seq,
           m_overflow,
           m_missed,
           m_busy,
           m_stray
           ));
    if (mode !== m_mode) fail($sformatf("mode %0d, model %0d", mode, m_mode));
    if (rate_boost !== m_boost) fail($sformatf("rate boost %b, model %b", rate_boost, m_boost));
    if (mrs_valid !== (m_phase == PHASE_MRS))
      fail($sformatf("MRS request %b, model phase %0d", mrs_valid, m_phase));
    if (m_phase == PHASE_MRS && mrs_value !== 8'(m_target))
      fail($sformatf("MRS value %0d, model %0d", mrs_value, m_target));
    if (fallback_event !== m_fallback_event)
      fail($sformatf("fallback event %b, model %b", fallback_event, m_fallback_event));

    // causes: CRC errors and gaps count only in message mode, where frames are not stray
    in_msg = (m_mode == RET_MSG);
    crc_n = in_msg ? ones(crc_err) : 0;
    seq_n = in_msg ? ones(seq_gap) : 0;
    stray_n = ones(stray_frame) + (in_msg ? 0 : ones(crc_err));
    overflow_n = ones(frame_overflow) + int'(exp_overflow);
    missed_n = ones(missed);
    busy_n = (m_mode == RET_BUSY) ? ones(busy_timeout) : 0;
    any_cause = (crc_n + seq_n + overflow_n + missed_n + busy_n) > 0;
    lowest = (crc_n > 0) ? CAUSE_CRC : (seq_n > 0) ? CAUSE_SEQ_GAP :
        (overflow_n > 0) ? CAUSE_OVERFLOW : (missed_n > 0) ? CAUSE_MISSED :
        (busy_n > 0) ? CAUSE_BUSY : CAUSE_NONE;

    if (clear) begin
      m_first = CAUSE_NONE;
      m_crc = 0;
      m_seq = 0;
      m_overflow = 0;
      m_missed = 0;
      m_busy = 0;
      m_stray = 0;
    end
    m_crc = saturate(m_crc + crc_n);
    m_seq = saturate(m_seq + seq_n);
    m_overflow = saturate(m_overflow + overflow_n);
    m_missed = saturate(m_missed + missed_n);
    m_busy = saturate(m_busy + busy_n);
    m_stray = saturate(m_stray + stray_n);
    if (m_first == CAUSE_NONE) m_first = lowest;

    // fallback and its clean sweeps
    m_fallback_event = any_cause && !m_fallback;
    if (any_cause) begin
      if (!m_fallback) seen_fallback++;
      m_fallback = 1'b1;
      m_clean = 0;
      m_fallback_left = sweep_cycles();
    end else begin
      fallback_end = sweep_step(m_fallback_left);
      if (m_fallback && fallback_end) begin
        m_clean++;
        if (m_clean >= ((cfg.exit_sweeps == 0) ? 1 : int'(cfg.exit_sweeps))) begin
          m_fallback = 1'b0;
          m_clean = 0;
          seen_exit++;
        end
      end
    end

    // mode change
    change_end = sweep_step(m_change_left);
    settle_end = (m_mode == RET_TABLE) ? exp_revolution : change_end;
    case (m_phase)
      PHASE_IDLE: begin
        if (cfg.mode != m_mode) begin
          m_phase = PHASE_DRAIN;
          m_target = cfg.mode;
          m_change_left = sweep_cycles();
        end
      end
      PHASE_DRAIN: if (change_end) m_phase = PHASE_MRS;
      PHASE_MRS: begin
        if (mrs_done) begin
          mode_changes[m_mode][m_target]++;
          m_phase = PHASE_SETTLE;
          m_mode = m_target;
          m_change_left = sweep_cycles();
          seen_mrs++;
        end
      end
      default: if (settle_end) m_phase = PHASE_IDLE;
    endcase
    m_boost = m_fallback || (m_phase != PHASE_IDLE);
  endtask

  // reset outputs
  task automatic check_reset_outputs();
    if (mode !== RET_NONE || rate_boost !== 1'b0 || mrs_valid !== 1'b0 ||
        fallback_event !== 1'b0 || push_valid !== '0 || wake !== 1'b0 ||
        wheel_overflow !== 1'b0 || wheel_revolution !== 1'b0)
      fail("outputs not at their reset values in reset");
    if (status.fallback !== 1'b0 || status.first_cause !== CAUSE_NONE ||
        status.crc_count !== '0 || status.seq_gap_count !== '0 || status.overflow_count !== '0 ||
        status.missed_count !== '0 || status.busy_timeout_count !== '0 ||
        status.stray_frame_count !== '0)
      fail("status not cleared in reset");
  endtask

  // stimulus drivers

  int mrs_wait;
  bit mrs_hold;
  int ready_percent[NUM_PC];
  logic [NUM_PC-1:0] ready_block;

  task automatic drive_cycle_inputs();
    mrs_done = 1'b0;
    if (mrs_valid && !mrs_hold) begin
      if (mrs_wait < 0) mrs_wait = $urandom_range(0, 12);
      if (mrs_wait == 0) begin
        mrs_done = 1'b1;
        mrs_wait = -1;
      end else begin
        mrs_wait--;
      end
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      push_ready[pc] = !ready_block[pc] && ($urandom_range(99) < ready_percent[pc]);
    end
  endtask

  task automatic clear_pulses();
    clear = 1'b0;
    crc_err = '0;
    seq_gap = '0;
    frame_overflow = '0;
    missed = '0;
    busy_timeout = '0;
    stray_frame = '0;
    win_en = 1'b0;
    win_we = 1'b0;
  endtask

  // one clock cycle: inputs are in place after the falling edge
  task automatic cycle();
    drive_cycle_inputs();
    #0.5;
    if (!rst_n) begin
      check_reset_outputs();
      model_reset();
    end else begin
      model_cycle();
    end
    @(negedge clk);
    clear_pulses();
  endtask

  task automatic run(int cycles);
    repeat (cycles) cycle();
  endtask

  task automatic run_until_idle(int limit);
    int waited = 0;
    while ((m_phase != PHASE_IDLE || cfg.mode != m_mode) && waited < limit) begin
      cycle();
      waited++;
    end
    if (waited >= limit) fail("mode change did not end");
  endtask

  task automatic run_until_fallback_ends(int limit);
    int waited = 0;
    while (m_fallback && waited < limit) begin
      cycle();
      waited++;
    end
    if (waited >= limit) fail("fallback did not end");
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    run(cycles);
    rst_n = 1'b1;
  endtask

  task automatic default_settings();
    cfg = RET_DEFAULT;
    cfg.sweep_intervals = 16'd4;
    cfg.exit_sweeps = 8'd2;
    cfg.slot_period = 24'd8;
    trefi = 16'd64;
    temp_shift = 2'd0;
    for (int pc = 0; pc < NUM_PC; pc++) ready_percent[pc] = 100;
    ready_block = '0;
    mrs_hold = 1'b0;
    mrs_wait = -1;
  endtask

  // window accesses, only while the wheel is stopped
  task automatic window_write(int index, wrt_entry_t entry);
    if (m_mode == RET_TABLE) fail("window write while the wheel runs");
    win_en = 1'b1;
    win_we = 1'b1;
    win_idx = WRT_IDX_W'(index);
    win_wdata = entry;
    cycle();
  endtask

  task automatic window_read(int index);
    if (m_mode == RET_TABLE) fail("window read while the wheel runs");
    win_en  = 1'b1;
    win_we  = 1'b0;
    win_idx = WRT_IDX_W'(index);
    cycle();
  endtask

  function automatic wrt_entry_t random_entry(int slot);
    wrt_entry_t entry;
    entry.reserved = 6'($urandom());
    entry.pc = 1'($urandom());
    entry.bank = MAX_BANK_W'($urandom());
    entry.row = MAX_ROW_W'($urandom());
    entry.slot = WHEEL_SLOT_W'(slot);
    return entry;
  endfunction

  // a sorted table of count entries; the slot list gives clusters where asked
  task automatic load_table(int slots[$]);
    slots.sort();
    foreach (slots[i]) window_write(i, random_entry(slots[i]));
    cfg.table_len = (WRT_IDX_W + 1)'(slots.size());
    // read a few back to be sure the load landed
    for (int i = 0; i < 8 && i < slots.size(); i++) window_read($urandom_range(slots.size() - 1));
    cycle();
  endtask

  task automatic change_mode(ret_mode_e target);
    cfg.mode = target;
    run_until_idle(2 * WHEEL_SLOTS * slot_cycles() + 8 * sweep_cycles() + 400);
  endtask

  // phases

  // the whole table written and read back in another order, with back-to-back reads
  task automatic phase_window();
    int order[$];
    for (int i = 0; i < WRT_DEPTH; i++) window_write(i, random_entry($urandom_range(2047)));
    for (int i = 0; i < WRT_DEPTH; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) window_read(order[i]);
    cycle();
    // overwrite some and read each at once
    for (int i = 0; i < 200; i++) begin
      int index;
      index = $urandom_range(WRT_DEPTH - 1);
      window_write(index, random_entry($urandom_range(2047)));
      window_read(index);
    end
    cycle();
    $display("tb_retention_ctrl: window done, errors %0d", errors);
  endtask

  // a revolution of the wheel at each temperature rate, with a random queue
  task automatic phase_wheel(int shift, int period, int percent);
    int slots[$];
    int start_push;
    int start_rev;
    default_settings();
    cfg.slot_period = 24'(period);
    temp_shift = 2'(shift);
    // up to period / 2 entries per slot keeps up even with the queue busy half the time
    for (int s = 0; s < WHEEL_SLOTS; s += $urandom_range(1, 24)) begin
      int count;
      count = $urandom_range(1, (slot_cycles() > 2) ? slot_cycles() / 2 : 1);
      for (int k = 0; k < count; k++) slots.push_back(s);
    end
    slots.push_back(WHEEL_SLOTS - 1);
    load_table(slots);
    for (int pc = 0; pc < NUM_PC; pc++) ready_percent[pc] = percent;
    start_push = seen_push;
    start_rev  = seen_revolution;
    change_mode(RET_TABLE);
    run(WHEEL_SLOTS * slot_cycles() / 3);
    need(seen_revolution > start_rev, "wheel revolution");
    need(seen_push - start_push > slots.size(), "scan of the whole table");
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: wheel at shift %0d, %0d entries, %0d pushes, errors %0d", shift,
             slots.size(), seen_push - start_push, errors);
  endtask

  // a queue held full stalls the scan over several slots, which overflow
  task automatic phase_stall();
    int slots[$];
    int start_overflow;
    int start_stall;
    default_settings();
    cfg.slot_period = 24'd6;
    for (int s = 0; s < 64; s++) slots.push_back(s * 3);
    load_table(slots);
    // entries alternate between the queues, so that the stall does not depend on the random
    // table and a blocked queue is met within two entries
    for (int i = 0; i < slots.size(); i++) begin
      wrt_entry_t entry;
      entry = table_model[i];
      entry.pc = 1'(i);
      window_write(i, entry);
    end
    start_overflow = seen_overflow;
    start_stall = seen_stall;
    change_mode(RET_TABLE);
    run(40);
    ready_block = 2'b01;
    run(120);
    ready_block = 2'b10;
    run(60);
    ready_block = 2'b00;
    run(300);
    need(seen_stall - start_stall > 100, "scan stalled by a full queue");
    need(seen_overflow > start_overflow, "overflow from a stalled scan");
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: stall done, errors %0d", errors);
  endtask

  // more entries in one slot than it has cycles, and a late last slot at the wrap
  task automatic phase_overflow();
    int slots[$];
    int start_overflow;
    default_settings();
    cfg.slot_period = 24'd4;
    for (int k = 0; k < 11; k++) slots.push_back(10);
    slots.push_back(12);
    for (int k = 0; k < 3; k++) slots.push_back(300);
    for (int k = 0; k < 9; k++) slots.push_back(WHEEL_SLOTS - 1);
    load_table(slots);
    start_overflow = seen_overflow;
    change_mode(RET_TABLE);
    run(WHEEL_SLOTS * 4 + 200);
    need(seen_overflow - start_overflow >= 4, "overflow of a full slot and at the wrap");
    // a period of zero acts as one
    cfg.slot_period = 24'd0;
    run(WHEEL_SLOTS + 50);
    cfg.slot_period = 24'd4;
    change_mode(RET_NONE);
    clear = 1'b1;
    cycle();
    run_until_fallback_ends(20 * sweep_cycles());

    // a last slot that takes exactly its cycles is not late at the wrap
    slots.delete();
    for (int k = 0; k < 4; k++) slots.push_back(WHEEL_SLOTS - 1);
    load_table(slots);
    start_overflow = seen_overflow;
    change_mode(RET_TABLE);
    run(WHEEL_SLOTS * 4 + 50);
    need(seen_overflow == start_overflow, "full last slot without overflow");
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: overflow done, %0d overflows, errors %0d",
             seen_overflow - start_overflow, errors);
  endtask

  // each cause alone, then together; outside message mode frames are stray
  task automatic phase_causes(ret_mode_e in_mode);
    default_settings();
    cfg.exit_sweeps = 8'd1;
    change_mode(in_mode);
    for (int cause = 0; cause < 6; cause++) begin
      clear = 1'b1;
      cycle();
      run($urandom_range(1, 5));
      case (cause)
        0: crc_err = 2'($urandom_range(1, 3));
        1: seq_gap = 2'($urandom_range(1, 3));
        2: frame_overflow = 2'($urandom_range(1, 3));
        3: missed = 2'($urandom_range(1, 3));
        4: busy_timeout = 2'($urandom_range(1, 3));
        default: stray_frame = 2'($urandom_range(1, 3));
      endcase
      cycle();
      run(3);
      run_until_fallback_ends(10 * sweep_cycles());
    end
    // two causes in one cycle: the lower code is the first
    for (int k = 0; k < 8; k++) begin
      clear = 1'b1;
      cycle();
      crc_err = 2'($urandom());
      seq_gap = 2'($urandom());
      frame_overflow = 2'($urandom());
      missed = 2'($urandom());
      busy_timeout = 2'($urandom());
      stray_frame = 2'($urandom());
      cycle();
      run(2);
    end
    // a clear in the cycle of an event keeps the event
    busy_timeout = 2'b01;
    clear = 1'b1;
    cycle();
    run_until_fallback_ends(10 * sweep_cycles());
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: causes in mode %0d done, errors %0d", in_mode, errors);
  endtask

  // clean sweeps end the fallback; a cause restarts the count
  task automatic phase_exit();
    int start_exit;
    default_settings();
    start_exit = seen_exit;
    for (int sweeps = 0; sweeps < 4; sweeps++) begin
      cfg.exit_sweeps = 8'(sweeps);
      missed = 2'b10;
      cycle();
      // a cause late in the run of clean sweeps
      run((sweeps == 0 ? 1 : sweeps) * sweep_cycles() - $urandom_range(1, 3));
      busy_timeout = 2'b01;
      cycle();
      run(sweep_cycles() / 2);
      missed = 2'b01;
      cycle();
      run_until_fallback_ends(10 * sweep_cycles());
      run(5);
    end
    // sweeps at every temperature shift and an odd interval count
    for (int shift = 0; shift < 4; shift++) begin
      temp_shift = 2'(shift);
      cfg.sweep_intervals = 16'($urandom_range(0, 9));
      trefi = 16'($urandom_range(0, 300));
      cfg.exit_sweeps = 8'($urandom_range(1, 3));
      missed = 2'b11;
      seq_gap = 2'b01;
      cycle();
      run_until_fallback_ends(40 * sweep_cycles() + 100);
    end

    // an interval count of zero acts as one, and an interval below one cycle lasts one
    for (int n = 0; n < 3; n++) begin
      int exits = seen_exit;
      temp_shift = (n == 2) ? 2'd3 : 2'd0;
      cfg.sweep_intervals = (n == 0) ? 16'd0 : 16'd5;
      trefi = (n == 0) ? 16'd64 : ((n == 1) ? 16'd3 : 16'd31);
      cfg.exit_sweeps = 8'd2;
      missed = 2'b01;
      cycle();
      run_until_fallback_ends(40 * sweep_cycles() + 100);
      need(seen_exit == exits + 1, $sformatf("fallback exit with short sweeps, case %0d", n));
    end
    need(seen_exit - start_exit >= 11, "fallback exits");
    $display("tb_retention_ctrl: exit done, errors %0d", errors);
  endtask

  // every count saturates at 16 bits
  task automatic phase_saturate();
    default_settings();
    change_mode(RET_MSG);
    clear = 1'b1;
    cycle();
    for (int i = 0; i < COUNT_MAX / 2 + 10; i++) begin
      crc_err = 2'b11;
      seq_gap = 2'b11;
      frame_overflow = 2'b11;
      missed = 2'b11;
      busy_timeout = 2'b11;
      stray_frame = 2'b11;
      cycle();
    end
    need(m_crc == COUNT_MAX && m_stray == COUNT_MAX, "saturated counts");
    run(5);
    clear = 1'b1;
    cycle();
    run_until_fallback_ends(10 * sweep_cycles());
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: saturation done, errors %0d", errors);
  endtask

  // every ordered pair of modes, with causes and temperature changes in between
  task automatic phase_changes();
    int slots[$];
    default_settings();
    cfg.slot_period = 24'd1;
    for (int s = 0; s < WHEEL_SLOTS; s += 64) slots.push_back(s);
    load_table(slots);
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        if (from == to) continue;
        if (m_mode != ret_mode_e'(from)) change_mode(ret_mode_e'(from));
        if ($urandom_range(3) == 0) busy_timeout = 2'b10;
        cycle();
        change_mode(ret_mode_e'(to));
        run($urandom_range(0, 20));
      end
    end
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        if (from != to) need(mode_changes[from][to] > 0, $sformatf("change %0d to %0d", from, to));
      end
    end
    change_mode(RET_NONE);
    run_until_fallback_ends(10 * sweep_cycles());
    $display("tb_retention_ctrl: mode changes done, errors %0d", errors);
  endtask

  // writes of the mode register while a change runs
  task automatic phase_write_during_change();
    default_settings();
    for (int k = 0; k < 12; k++) begin
      int wait_cycles;
      cfg.mode = ret_mode_e'($urandom_range(0, 2));
      wait_cycles = $urandom_range(0, 3 * sweep_cycles());
      run(wait_cycles);
      cfg.mode = ret_mode_e'($urandom_range(0, 2));
      run($urandom_range(0, 2 * sweep_cycles()));
      if ($urandom_range(1) == 0) cfg.mode = m_mode;
      run_until_idle(20 * sweep_cycles());
    end
    // back to the original mode during the drain, which then needs a second change
    cfg.mode = RET_BUSY;
    run(sweep_cycles() / 2);
    cfg.mode = m_mode;
    run_until_idle(20 * sweep_cycles());
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: writes during changes done, errors %0d", errors);
  endtask

  // reset during a change, in fallback, with the wheel running, and before initialization
  task automatic phase_reset();
    int slots[$];
    wrt_entry_t saved;
    default_settings();
    for (int s = 0; s < 400; s++) slots.push_back(s);
    load_table(slots);
    saved = table_model[7];

    // in the MRS step, with the request held
    mrs_hold = 1'b1;
    cfg.mode = RET_MSG;
    run(sweep_cycles() + 10);
    need(m_phase == PHASE_MRS, "held MRS request");
    reset_dut(3);
    mrs_hold = 1'b0;
    cfg = RET_DEFAULT;
    cfg.sweep_intervals = 16'd4;
    run(20);

    // in fallback with the wheel scanning
    cfg.slot_period = 24'd3;
    cfg.table_len   = 14'(slots.size());
    change_mode(RET_TABLE);
    busy_timeout = 2'b11;
    cycle();
    run(500);
    reset_dut(2);
    cfg.mode = RET_NONE;
    run(20);

    // the table survives the reset
    window_read(7);
    cycle();
    if (table_model[7] !== saved) fail("model table changed");

    // a mode written before initialization waits for it
    init_done = 1'b0;
    reset_dut(2);
    cfg.mode = RET_BUSY;
    run(3 * sweep_cycles());
    need(m_phase == PHASE_DRAIN, "drain held before initialization");
    init_done = 1'b1;
    change_mode(RET_BUSY);
    change_mode(RET_NONE);
    $display("tb_retention_ctrl: reset done, errors %0d", errors);
  endtask

  initial begin
    model_reset();
    default_settings();
    clear_pulses();
    init_done = 1'b1;
    mrs_done = 1'b0;
    push_ready = '1;
    win_idx = '0;
    win_wdata = '0;
    seen_push = 0;
    seen_stall = 0;
    seen_overflow = 0;
    seen_revolution = 0;
    seen_fallback = 0;
    seen_exit = 0;
    seen_mrs = 0;
    for (int a = 0; a < 4; a++) for (int b = 0; b < 4; b++) mode_changes[a][b] = 0;

    @(negedge clk);
    reset_dut(3);
    run(10);

    phase_window();
    phase_wheel(0, 16, 100);
    phase_wheel(1, 16, 80);
    phase_wheel(2, 16, 70);
    phase_stall();
    phase_overflow();
    phase_causes(RET_NONE);
    phase_causes(RET_MSG);
    phase_causes(RET_BUSY);
    phase_exit();
    phase_changes();
    phase_write_during_change();
    phase_saturate();
    phase_reset();

    need(seen_mrs >= 12, "mode-register writes");
    need(seen_fallback >= 10, "fallback entries");
    $display(
        "tb_retention_ctrl: %0d cycles, %0d pushes, %0d stalls, %0d overflows, %0d revolutions, %0d fallbacks, %0d exits, %0d MRS",
        cyc, seen_push, seen_stall, seen_overflow, seen_revolution, seen_fallback, seen_exit,
        seen_mrs);
    if (errors != 0) $error("tb_retention_ctrl: FAILED with %0d errors", errors);
    else $display("tb_retention_ctrl: PASSED");
    $finish;
  end

endmodule
