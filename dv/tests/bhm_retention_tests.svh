localparam int unsigned RET_IRQ_BIT = 4;
localparam int unsigned SWEEP_REFRESHES = 8192;
localparam int unsigned WEAK_RETENTION = 3_200_000;
localparam longint RET_POLL = 100;
localparam real RET_RATE_TOLERANCE = 0.1;

typedef struct {
  logic       fallback;
  logic       changing;
  ret_cause_e first_cause;
  ret_mode_e  mode;
} ret_status_view_t;

typedef struct {
  int unsigned crc;
  int unsigned seq_gap;
  int unsigned overflow;
  int unsigned missed;
  int unsigned busy_timeout;
  int unsigned stray;
} ret_counts_t;

typedef struct {
  int unsigned pc;
  int unsigned bank;
  int unsigned row;
  int unsigned slot;
} ret_entry_t;

// settings in use
int unsigned ret_scale = 1;
int unsigned ret_intervals = SWEEP_REFRESHES;
int unsigned ret_window = 25000;
int unsigned ret_slot_period = 1562;
int unsigned ret_permille = 0;
bit ret_sweep_short = 1'b0;
ret_entry_t ret_rows[$];
ret_entry_t ret_table[$];

// MR15 writes and retention events seen on the port
longint ret_mrs_cycle[NUM_PC];
logic [7:0] ret_mrs_value[NUM_PC];
int unsigned ret_mrs_count[NUM_PC];
longint ret_refresh_cycle[NUM_PC];
longint ret_weak_acts[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    ret_mrs_cycle[pc] = -1;
    ret_mrs_value[pc] = '0;
    ret_mrs_count[pc] = 0;
    ret_refresh_cycle[pc] = -1;
    ret_weak_acts[pc] = 0;
  end
end

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (rst_n && phy_row_cmd[pc].op == ROW_MRS && phy_row_cmd[pc].bank[3:0] == RET_MR) begin
      ret_mrs_cycle[pc] <= cycle;
      ret_mrs_value[pc] <= phy_row_cmd[pc].row[7:0];
      ret_mrs_count[pc] <= ret_mrs_count[pc] + 1;
    end
    if (rst_n && phy_row_cmd[pc].op inside {ROW_REF, ROW_REFPB}) ret_refresh_cycle[pc] <= cycle;
  end
end

// reference receiver of the sideband, by the frame rules alone
int unsigned sb_good[NUM_PC];
int unsigned sb_bad[NUM_PC];
int unsigned sb_gaps[NUM_PC];
int unsigned sb_nibbles[NUM_PC];
int unsigned sb_quiet[NUM_PC];
logic [47:0] sb_frame[NUM_PC];
int sb_expected[NUM_PC];
longint sb_last_start[NUM_PC];
longint sb_close_spacing[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    sb_good[pc] = 0;
    sb_bad[pc] = 0;
    sb_gaps[pc] = 0;
    sb_nibbles[pc] = 0;
    sb_quiet[pc] = 0;
    sb_expected[pc] = -1;
    sb_last_start[pc] = -1000;
    sb_close_spacing[pc] = 0;
  end
end

function automatic logic [7:0] sb_crc(logic [39:0] bits);
  logic [7:0] crc;
  crc = '0;
  for (int i = 39; i >= 0; i--) crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ bits[i]) ? 8'h07 : 8'h00);
  return crc;
endfunction

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (sb_strobe[pc] === 1'b1) begin
      if (sb_nibbles[pc] == 0) begin
        if (cycle - sb_last_start[pc] < SB_NIBBLES) sb_close_spacing[pc]++;
        sb_last_start[pc] = cycle;
      end
      sb_frame[pc] = {sb_frame[pc][43:0], sb_data[pc]};
      sb_nibbles[pc]++;
      sb_quiet[pc] = 0;
      if (sb_nibbles[pc] == SB_NIBBLES) begin
        sb_nibbles[pc] = 0;
        if (sb_frame[pc][47:44] != 4'b1010 || sb_frame[pc][43:40] != 4'b0001 || sb_crc(
                sb_frame[pc][47:8]
            ) != sb_frame[pc][7:0]) begin
          sb_bad[pc]++;
        end else begin
          if (sb_expected[pc] >= 0 && sb_frame[pc][39:32] != 8'(sb_expected[pc])) sb_gaps[pc]++;
          sb_expected[pc] = (int'(sb_frame[pc][39:32]) + 1) % 256;
          sb_good[pc]++;
        end
      end
    end else if (sb_nibbles[pc] != 0) begin
      sb_quiet[pc]++;
      if (sb_quiet[pc] > 4) begin
        sb_nibbles[pc] = 0;
        sb_quiet[pc]   = 0;
        sb_bad[pc]++;
      end
    end
  end
end

// per-lane base die access
task automatic dev_send_frame(int unsigned pc, int unsigned bank, int unsigned row, bit forced,
                              bit bad_type = 1'b0);
  if (pc == 0) g_dev[0].u_dev.send_frame(bank, row, forced, bad_type);
  else g_dev[1].u_dev.send_frame(bank, row, forced, bad_type);
endtask

task automatic dev_inject_crc(int unsigned pc);
  if (pc == 0) g_dev[0].u_dev.inject_crc_error(1);
  else g_dev[1].u_dev.inject_crc_error(1);
endtask

task automatic dev_inject_drop(int unsigned pc);
  if (pc == 0) g_dev[0].u_dev.inject_dropped_frame(1);
  else g_dev[1].u_dev.inject_dropped_frame(1);
endtask

task automatic dev_inject_gap(int unsigned pc, int unsigned cycles);
  if (pc == 0) g_dev[0].u_dev.inject_strobe_gap(cycles);
  else g_dev[1].u_dev.inject_strobe_gap(cycles);
endtask

task automatic dev_add_weak_row(int unsigned pc, int unsigned bank, int unsigned row,
                                longint phase);
  if (ret_sweep_short) test_fail("a weak row placed with the sweep shortened by RET_SWEEP");
  if (pc == 0) g_dev[0].u_dev.add_weak_row(bank, row, phase);
  else g_dev[1].u_dev.add_weak_row(bank, row, phase);
endtask

function automatic int unsigned dev_frames_sent(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.frames_sent() : g_dev[1].u_dev.frames_sent();
endfunction

function automatic int unsigned dev_frames_queued(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.frames_queued() : g_dev[1].u_dev.frames_queued();
endfunction

function automatic int unsigned dev_rows_appended(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.rows_appended() : g_dev[1].u_dev.rows_appended();
endfunction

function automatic int unsigned dev_swept_row(int unsigned pc, int unsigned bank, longint since);
  return (pc == 0) ? g_dev[0].u_dev.swept_row(bank, since) : g_dev[1].u_dev.swept_row(bank, since);
endfunction

function automatic bit dev_opened_since_sweep(int unsigned pc, int unsigned bank, int unsigned row);
  return (pc == 0) ? g_dev[0].u_dev.opened_since_sweep(bank, row) :
      g_dev[1].u_dev.opened_since_sweep(bank, row);
endfunction

function automatic longint dev_row_age(int unsigned pc, int unsigned bank, int unsigned row);
  return (pc == 0) ? g_dev[0].u_dev.weak_row_age(bank, row) :
      g_dev[1].u_dev.weak_row_age(bank, row);
endfunction

task automatic dev_set_busy_limit(int unsigned cycles);
  g_dev[0].u_dev.set_busy_limit(cycles);
  g_dev[1].u_dev.set_busy_limit(cycles);
endtask

task automatic dev_set_guard(int unsigned rate);
  g_dev[0].u_dev.set_base_die_guard(rate);
  g_dev[1].u_dev.set_base_die_guard(rate);
endtask

function automatic int unsigned dev_retention_violations();
  return g_dev[0].u_dev.retention_violations() + g_dev[1].u_dev.retention_violations();
endfunction

// sweep and wheel lengths in cycles at the temperature code in use
function automatic int unsigned temp_shift();
  return shift_of(temp_rate);
endfunction

function automatic longint sweep4_cycles();
  return longint'(ret_intervals) * longint'(TIMING_DEFAULT.trefi >> (temp_shift() + 2));
endfunction

function automatic longint revolution_cycles();
  return longint'(WHEEL_SLOTS) * longint'(ret_slot_period >> temp_shift());
endfunction

function automatic longint weak_cycles();
  return longint'(WEAK_RETENTION / ret_scale) >> temp_shift();
endfunction

// settings, with retention and the sweep scaled by one factor
task automatic ret_configure(int unsigned scale, int unsigned window, int unsigned urgent,
                             int unsigned slot_period, int unsigned exit_sweeps);
  ret_scale = scale;
  ret_intervals = SWEEP_REFRESHES / scale;
  ret_window = window;
  ret_slot_period = slot_period;
  set_device_scale(scale);
  g_dev[0].u_dev.set_base_die_window(window);
  g_dev[1].u_dev.set_base_die_window(window);
  reg_write(REG_RET_SWEEP, ret_intervals);
  reg_write(REG_RET_WINDOW, window);
  reg_write(REG_RET_URGENT, urgent);
  reg_write(REG_RET_WHEEL, slot_period);
  reg_write(REG_RET_EXIT, exit_sweeps);
  reg_expect(REG_RET_SWEEP, ret_intervals, "RET_SWEEP");
  reg_expect(REG_RET_WINDOW, window, "RET_WINDOW");
  reg_expect(REG_RET_URGENT, urgent, "RET_URGENT");
  reg_expect(REG_RET_WHEEL, slot_period, "RET_WHEEL");
  reg_expect(REG_RET_EXIT, exit_sweeps, "RET_EXIT");
  $display("retention: scale %0d, sweep %0d intervals, window %0d, urgent %0d, slot period %0d",
           scale, ret_intervals, window, urgent, slot_period);
endtask

task automatic ret_read_status(output ret_status_view_t view);
  logic [31:0] data;
  reg_read(REG_RET_STATUS, data);
  view.fallback = data[0];
  view.changing = data[1];
  view.first_cause = ret_cause_e'(data[6:4]);
  view.mode = ret_mode_e'(data[9:8]);
endtask

task automatic ret_read_counts(output ret_counts_t counts);
  logic [31:0] data;
  reg_read(REG_RET_COUNT0, data);
  counts.crc = data[15:0];
  counts.seq_gap = data[31:16];
  reg_read(REG_RET_COUNT1, data);
  counts.overflow = data[15:0];
  counts.missed   = data[31:16];
  reg_read(REG_RET_COUNT2, data);
  counts.busy_timeout = data[15:0];
  counts.stray = data[31:16];
endtask

function automatic string counts_text(ret_counts_t counts);
  return $sformatf(
      "crc %0d, seq gap %0d, overflow %0d, missed %0d, busy timeout %0d, stray %0d",
      counts.crc,
      counts.seq_gap,
      counts.overflow,
      counts.missed,
      counts.busy_timeout,
      counts.stray
  );
endfunction

task automatic ret_expect_counts(ret_counts_t expected, string where);
  ret_counts_t counts;
  ret_read_counts(counts);
  $display("retention %s: %s", where, counts_text(counts));
  if (counts != expected) begin
    test_fail(
        $sformatf(
        "retention %s: counts %s, expected %s", where, counts_text(counts), counts_text(expected)));
  end
endtask

task automatic ret_expect_status(logic fallback, ret_cause_e first_cause, ret_mode_e mode,
                                 string where);
  ret_status_view_t view;
  ret_read_status(view);
  $display("retention %s: fallback %0b changing %0b first cause %0d mode %0d at cycle %0d", where,
           view.fallback, view.changing, view.first_cause, view.mode, cycle);
  if (view.fallback !== fallback || view.first_cause !== first_cause || view.mode !== mode ||
      view.changing !== 1'b0) begin
    test_fail($sformatf(
              "retention %s: RET_STATUS fallback %0b first cause %0d mode %0d changing %0b, expected %0b %0d %0d 0",
              where,
              view.fallback,
              view.first_cause,
              view.mode,
              view.changing,
              fallback,
              first_cause,
              mode
              ));
  end
endtask

function automatic ret_counts_t no_counts();
  ret_counts_t counts;
  counts = '{default: 0};
  return counts;
endfunction

// rate in use on both pseudo channels as a power of two of 1X
task automatic ret_expect_rate(int expected, string where);
  logic [31:0] data;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(ref_stat(pc, 0), data);
    if (int'(data[18:16]) != expected) begin
      test_fail($sformatf(
                "retention %s: pc%0d RATE_SHIFT %0d, expected %0d", where, pc, data[18:16], expected
                ));
    end
  end
endtask

task automatic ret_expect_mr15(ret_mode_e mode, string where);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (device_mode_register(pc, RET_MR) !== 8'(mode)) begin
      test_fail($sformatf(
                "retention %s: pc%0d device MR15 %h, expected %0d",
                where,
                pc,
                device_mode_register(
                    pc, RET_MR
                ),
                mode
                ));
    end
  end
endtask

// weak rows
task automatic ret_add_population(int unsigned permille);
  weak_row_t  rows  [$];
  ret_entry_t entry;
  if (ret_sweep_short) test_fail("weak rows placed with the sweep shortened by RET_SWEEP");
  for (int pc = 0; pc < NUM_PC; pc++) begin
    rows.delete();
    if (pc == 0) g_dev[0].u_dev.add_weak_population(permille, ret_scale, rows);
    else g_dev[1].u_dev.add_weak_population(permille, ret_scale, rows);
    foreach (rows[i]) begin
      entry.pc   = pc;
      entry.bank = rows[i].bank;
      entry.row  = rows[i].row;
      entry.slot = $urandom_range(WHEEL_SLOTS - 1);
      ret_rows.push_back(entry);
    end
  end
  $display("retention: %0d weak rows (%0d permille, scale %0d) at cycle %0d", ret_rows.size(),
           permille, ret_scale, cycle);
endtask

// phases that the wheel, started at slot 0 now, reaches in time
task automatic ret_activate_table_rows();
  longint span;
  foreach (ret_table[i]) begin
    span = weak_cycles() - longint'(ret_table[i].slot + 2) * longint'(ret_slot_period >>
                                                                       temp_shift()) -
        longint'(ret_window);
    if (span < 1) span = 1;
    dev_add_weak_row(ret_table[i].pc, ret_table[i].bank, ret_table[i].row,
                     (longint'($urandom()) % span) << temp_shift());
  end
endtask

function automatic logic [38:0] table_word(ret_entry_t entry);
  wrt_entry_t word;
  word = '0;
  word.pc = 1'(entry.pc);
  word.bank = MAX_BANK_W'(entry.bank);
  word.row = MAX_ROW_W'(entry.row);
  word.slot = WHEEL_SLOT_W'(entry.slot);
  return word;
endfunction

// the table is written sorted by slot, then some entries are read back
task automatic ret_load_table(ret_entry_t entries[$]);
  logic [38:0] word;
  logic [31:0] low;
  logic [31:0] high;
  int unsigned index;
  ret_table = entries;
  ret_table.sort(entry) with (entry.slot);
  reg_write(REG_WR_ADDR, 32'h8000_0000);
  foreach (ret_table[i]) begin
    word = table_word(ret_table[i]);
    reg_write(REG_WR_DATA0, word[31:0]);
    reg_write(REG_WR_DATA1, 32'(word[38:32]));
  end
  reg_write(REG_RET_TABLE_LEN, ret_table.size());
  reg_expect(REG_RET_TABLE_LEN, ret_table.size(), "RET_TABLE_LEN");
  for (int n = 0; n < 8 && ret_table.size() != 0; n++) begin
    index = (n == 0) ? ret_table.size() - 1 : $urandom_range(ret_table.size() - 1);
    word  = table_word(ret_table[index]);
    reg_write(REG_WR_ADDR, index);
    reg_read(REG_WR_DATA0, low);
    reg_read(REG_WR_DATA1, high);
    if (low !== word[31:0] || high[6:0] !== word[38:32]) begin
      test_fail($sformatf("table entry %0d reads %h_%h, written %h", index, high[6:0], low, word));
    end
  end
  $display("retention: %0d table entries loaded by cycle %0d", ret_table.size(), cycle);
endtask

// a mode change, timed against its steps; weak rows can be added when the new method starts
task automatic ret_change(ret_mode_e mode, bit add_at_switch = 1'b0, bit table_at_switch = 1'b0);
  ret_status_view_t view;
  ret_mode_e old;
  longint write_cycle;
  longint switch_cycle;
  longint end_cycle;
  longint step1;
  longint step3;
  longint timeout;
  int unsigned count0;
  int unsigned count1;
  ret_read_status(view);
  old = view.mode;
  count0 = ret_mrs_count[0];
  count1 = ret_mrs_count[1];
  step1 = sweep4_cycles();
  step3 = (mode == RET_TABLE) ? revolution_cycles() : sweep4_cycles();
  timeout = 3 * step1 + 2 * step3 + 40000;
  reg_write(REG_RET_CTRL, 32'(mode));
  write_cycle = cycle;
  reg_expect(REG_RET_CTRL, 32'(mode), "RET_CTRL");
  ret_read_status(view);
  if (view.changing !== 1'b1 || view.mode !== old) begin
    test_fail(
        $sformatf(
        "change to %0d: CHANGING %0b mode %0d just after the write", mode, view.changing, view.mode
        ));
  end
  wait_cycles(TIMING_DEFAULT.trefi);
  ret_expect_rate(temp_shift() + 2, $sformatf("change %0d to %0d, first step", old, mode));

  // the MRS on both lanes ends the first step
  while ((ret_mrs_count[0] == count0 || ret_mrs_count[1] == count1) &&
         cycle - write_cycle < timeout) begin
    @(posedge clk);
  end
  switch_cycle = cycle;
  if (ret_mrs_count[0] == count0 || ret_mrs_count[1] == count1) begin
    test_fail($sformatf(
              "change %0d to %0d: no MR15 write on both lanes in %0d cycles", old, mode, timeout));
    return;
  end
  if (add_at_switch) ret_add_population(ret_permille);
  if (table_at_switch) ret_activate_table_rows();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (ret_mrs_value[pc][1:0] != 2'(mode)) begin
      test_fail($sformatf("change to %0d: pc%0d MR15 written with %h", mode, pc, ret_mrs_value[pc]
                ));
    end
  end
  $display("retention: change %0d to %0d, MR15 at cycle %0d, %0d cycles after the write", old,
           mode, switch_cycle, switch_cycle - write_cycle);
  if (switch_cycle - write_cycle < step1 - TIMING_DEFAULT.trefi) begin
    test_fail($sformatf(
              "change %0d to %0d: old method ran %0d cycles at 4X, a 4X sweep is %0d",
              old,
              mode,
              switch_cycle - write_cycle,
              step1
              ));
  end

  // the third step keeps 4X for a period of the new method
  do begin
    wait_cycles(RET_POLL);
    ret_read_status(view);
  end while (view.changing === 1'b1 && cycle - write_cycle < timeout);
  end_cycle = cycle;
  $display("retention: change %0d to %0d ended at cycle %0d, %0d cycles after the MR15 write", old,
           mode, end_cycle, end_cycle - switch_cycle);
  if (view.changing !== 1'b0) begin
    test_fail($sformatf("change %0d to %0d: CHANGING still set after %0d cycles", old, mode, timeout
              ));
  end
  if (view.mode !== mode) begin
    test_fail($sformatf("change %0d to %0d: RET_STATUS.MODE %0d", old, mode, view.mode));
  end
  if (end_cycle - switch_cycle < step3 - TIMING_DEFAULT.trefi) begin
    test_fail($sformatf(
              "change %0d to %0d: 4X held %0d cycles after the switch, a period is %0d",
              old,
              mode,
              end_cycle - switch_cycle,
              step3
              ));
  end
  ret_expect_mr15(mode, $sformatf("change %0d to %0d", old, mode));
  if (!view.fallback) begin
    wait_cycles(TIMING_DEFAULT.trefi);
    ret_expect_rate(temp_shift(), $sformatf("after change %0d to %0d", old, mode));
  end
endtask

// traffic that avoids nothing, kept up until stopped
task automatic ret_run(longint cycles, int unsigned write_pct = 50);
  longint stop;
  stop = cycle + cycles;
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  fork
    background_traffic(write_pct, 6);
    begin
      while (cycle < stop) @(posedge clk);
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
endtask

function automatic void sb_report(string where);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("sideband %s: pc%0d %0d good frames, %0d bad, %0d sequence gaps", where, pc,
             sb_good[pc], sb_bad[pc], sb_gaps[pc]);
    if (sb_close_spacing[pc] != 0) begin
      test_fail($sformatf(
                "sideband: pc%0d %0d frames started within 12 cycles of the last",
                pc,
                sb_close_spacing[pc]
                ));
    end
  end
endfunction

// a frame already on the wires when MR15 leaves message mode may end after the switch, so a
// change away from message mode may add one stray frame per lane
task automatic ret_expect_clean(ret_mode_e mode, string where, int unsigned stray_allowed = 0);
  ret_counts_t counts;
  sb_report(where);
  ret_expect_status(1'b0, CAUSE_NONE, mode, where);
  ret_read_counts(counts);
  $display("retention %s: %s", where, counts_text(counts));
  if (counts.stray > stray_allowed) begin
    test_fail(
        $sformatf(
        "retention %s: %0d stray frames, at most %0d expected", where, counts.stray, stray_allowed
        ));
  end
  counts.stray = 0;
  if (counts != no_counts())
    test_fail($sformatf("retention %s: counts %s", where, counts_text(counts)));
  if (dev_retention_violations() != 0) begin
    test_fail($sformatf("retention %s: %0d retention violations", where, dev_retention_violations()
              ));
  end
endtask

// deadline queue status after the run
task automatic ret_expect_dlq_peak(bit used, string where);
  logic [31:0] data;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(REG_RET_DLQ0 + APB_ADDR_W'(4 * pc), data);
    $display("retention %s: pc%0d deadline queue count %0d peak %0d", where, pc, data[6:0],
             data[14:8]);
    if (used && data[14:8] == 0) begin
      test_fail($sformatf(
                "retention %s: pc%0d deadline queue peak 0 after %0d frames",
                where,
                pc,
                dev_frames_sent(
                    pc
                )
                ));
    end
  end
endtask

// frame rate of each lane's base die over a window
longint ret_rate_frames[NUM_PC];
longint ret_rate_cycle;
longint ret_rate_stop_frames[NUM_PC];
longint ret_rate_stop_cycle;

function automatic void ret_rate_start();
  for (int pc = 0; pc < NUM_PC; pc++) ret_rate_frames[pc] = dev_frames_sent(pc);
  ret_rate_cycle = cycle;
endfunction

function automatic void ret_rate_stop();
  for (int pc = 0; pc < NUM_PC; pc++) ret_rate_stop_frames[pc] = dev_frames_sent(pc);
  ret_rate_stop_cycle = cycle;
endfunction

// steady rate of a population on one pseudo channel, 3 * p * NUM_BANKS * rows / 8192 frames per
// tREFI, because each weak row needs three refreshes beside the sweep in a nominal retention
function automatic real ret_steady_rate(int unsigned permille);
  return 3.0 * real'(permille) / 1000.0 * real'(NUM_BANKS) * real'(longint'(1) << ROW_BITS) /
      real'(SWEEP_REFRESHES);
endfunction

// frames per tREFI of each lane in the window, reported and held to the steady rate, from below
// only or from both sides
function automatic void ret_expect_rate_window(string name, int unsigned permille, bit both_sides);
  longint sent;
  longint cycles;
  real    expected;
  real    rate;
  string  target;
  cycles = ret_rate_stop_cycle - ret_rate_cycle;
  expected = ret_steady_rate(permille);
  target = both_sides ? $sformatf("%0.1f+-%0.0f%%", expected, 100.0 * RET_RATE_TOLERANCE) :
      $sformatf(">=%0.2f", (1.0 - RET_RATE_TOLERANCE) * expected);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    sent = ret_rate_stop_frames[pc] - ret_rate_frames[pc];
    rate = real'(sent) * real'(TIMING_DEFAULT.trefi) / real'(cycles);
    $display("%s: pc%0d %0d frames in %0d cycles, %0.2f a tREFI against %0.2f", name, pc, sent,
             cycles, rate, expected);
    figure($sformatf("%s_rate_pc%0d", name, pc), rate, "frames_per_tREFI", target);
    if (rate < (1.0 - RET_RATE_TOLERANCE) * expected ||
        (both_sides && rate > (1.0 + RET_RATE_TOLERANCE) * expected)) begin
      test_fail($sformatf(
                "%s: pc%0d %0.2f frames per tREFI, the specification gives %0.2f",
                name,
                pc,
                rate,
                expected
                ));
    end
  end
endfunction

// settings at a scale of 128: weak retention 25,000 cycles, a 4X sweep 24,960, a revolution
// 22,528 and a window of 2,000; RET_SCALE=256 halves each of them for shorter runs
function automatic int unsigned ret_run_scale();
  int unsigned scale;
  if (!$value$plusargs("RET_SCALE=%d", scale)) scale = 128;
  return scale;
endfunction

// RET_SWEEP shortens only the sweep, which is safe in runs that place no weak row
task automatic ret_setup_scaled(int unsigned exit_sweeps = 2, int unsigned urgent = 500);
  int unsigned scale;
  int unsigned intervals;
  scale = ret_run_scale();
  ret_configure(scale, 2000 * 128 / scale, urgent * 128 / scale, 11 * 128 / scale, exit_sweeps);
  if ($value$plusargs("RET_SWEEP=%d", intervals)) begin
    ret_sweep_short = 1'b1;
    ret_intervals   = intervals;
    reg_write(REG_RET_SWEEP, intervals);
    reg_expect(REG_RET_SWEEP, intervals, "RET_SWEEP");
    $display("retention: sweep shortened to %0d intervals", intervals);
  end
endtask

// modes
task automatic test_ret_mode_none();
  int unsigned sweeps;
  if (!$value$plusargs("SWEEPS=%d", sweeps)) sweeps = 4;
  wait_init();
  reg_expect(REG_RET_CTRL, 32'h0, "RET_CTRL");
  reg_expect(REG_RET_WINDOW, 32'd25000, "RET_WINDOW");
  reg_expect(REG_RET_URGENT, 32'd6250, "RET_URGENT");
  reg_expect(REG_RET_EXIT, 32'd2, "RET_EXIT");
  reg_expect(REG_RET_WHEEL, 32'd1562, "RET_WHEEL");
  reg_expect(REG_RET_SWEEP, 32'd8192, "RET_SWEEP");
  reg_expect(REG_RET_TABLE_LEN, 32'd0, "RET_TABLE_LEN");
  reg_expect(REG_RET_STATUS, 32'h0, "RET_STATUS");
  ret_setup_scaled();

  // a write of the mode in effect starts no change
  reg_write(REG_RET_CTRL, 32'(RET_NONE));
  ret_expect_status(1'b0, CAUSE_NONE, RET_NONE, "none rewritten");
  ret_run(sweeps * sweep4_cycles());
  if (ret_mrs_count[0] + ret_mrs_count[1] != 0) test_fail("mode none: MR15 written");
  ret_expect_rate(0, "mode none");
  ret_expect_mr15(RET_NONE, "mode none");
  ret_expect_clean(RET_NONE, "mode none");
  ret_expect_dlq_peak(1'b0, "mode none");
endtask

task automatic test_ret_mode(ret_mode_e mode);
  int unsigned frames[NUM_PC];
  int unsigned appended[NUM_PC];
  int unsigned retentions;
  logic [31:0] data;
  if (!$value$plusargs("PERMILLE=%d", ret_permille)) ret_permille = 10;
  if (!$value$plusargs("RETENTIONS=%d", retentions)) retentions = 3;
  wait_init();
  ret_setup_scaled();
  if (mode == RET_TABLE) begin
    for (int n = 0; n < 64; n++) begin
      ret_entry_t entry;
      entry.pc   = $urandom_range(1);
      entry.bank = $urandom_range(NUM_BANKS - 1);
      entry.row  = $urandom_range((1 << ROW_BITS) - 1);
      entry.slot = $urandom_range(WHEEL_SLOTS - 1);
      ret_rows.push_back(entry);
    end
    ret_load_table(ret_rows);
  end
  ret_change(mode, mode != RET_TABLE, mode == RET_TABLE);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    frames[pc]   = dev_frames_sent(pc);
    appended[pc] = dev_rows_appended(pc);
  end
  ret_run(retentions * weak_cycles());
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("retention mode %0d: pc%0d %0d frames, %0d appended refreshes", mode, pc,
             dev_frames_sent(pc) - frames[pc], dev_rows_appended(pc) - appended[pc]);
    if (mode == RET_MSG && dev_frames_sent(pc) == frames[pc]) begin
      test_fail($sformatf("message mode: no frame from the pc%0d base die", pc));
    end
    if (mode != RET_MSG && dev_frames_sent(pc) != 0) begin
      test_fail($sformatf("mode %0d: the pc%0d base die sent frames", mode, pc));
    end
    if (mode == RET_BUSY && dev_rows_appended(pc) == appended[pc]) begin
      test_fail($sformatf("busy mode: no appended refresh on pc%0d", pc));
    end
    if (mode == RET_BUSY) begin
      reg_read(ref_stat(pc, 1), data);
      if (data[15:0] == 0) test_fail($sformatf("busy mode: pc%0d BUSY_EXT_COUNT 0", pc));
    end
  end
  if (mode == RET_TABLE) begin
    bit slverr;
    u_apb.read(REG_WR_DATA0, data, slverr);
    if (!slverr) test_fail("table mode: a table read with the wheel running answered OKAY");
    u_apb.write(REG_WR_DATA1, 32'h0, slverr);
    if (!slverr) test_fail("table mode: a table write with the wheel running answered OKAY");
  end
  ret_expect_dlq_peak(mode inside {RET_MSG, RET_TABLE}, $sformatf("mode %0d", mode));
  ret_expect_clean(mode, $sformatf("mode %0d", mode));
endtask

// fallback
task automatic ret_enable_irq();
  reg_write(REG_IRQ_ENABLE, 32'h1 << RET_IRQ_BIT);
endtask

task automatic ret_expect_irq(bit set, string where);
  logic [31:0] data;
  reg_read(REG_IRQ_STATUS, data);
  if (data[RET_IRQ_BIT] !== set) begin
    test_fail($sformatf("%s: IRQ_STATUS %h, RET_FALLBACK expected %0b", where, data, set));
  end
  @(negedge clk);
  if (irq !== set) test_fail($sformatf("%s: irq_o %b with RET_FALLBACK enabled", where, irq));
  if (set) begin
    reg_write(REG_IRQ_STATUS, 32'h1 << RET_IRQ_BIT);
    wait_cycles(2);
    @(negedge clk);
    if (irq !== 1'b0) test_fail($sformatf("%s: irq_o high after RET_FALLBACK was cleared", where));
  end
endtask

// fallback is left after RET_EXIT clean 4X sweeps counted from the last event
task automatic ret_expect_exit(longint event_cycle, int unsigned sweeps, string where);
  ret_status_view_t view;
  longint fall;
  longint timeout;
  timeout = event_cycle + longint'(sweeps + 2) * sweep4_cycles() + 20000;
  ret_expect_rate(temp_shift() + 2, $sformatf("%s, in fallback", where));
  do begin
    wait_cycles(RET_POLL);
    ret_read_status(view);
  end while (view.fallback === 1'b1 && cycle < timeout);
  fall = cycle;
  $display("retention %s: fallback left %0d cycles after the event, a 4X sweep is %0d", where,
           fall - event_cycle, sweep4_cycles());
  if (view.fallback !== 1'b0) begin
    test_fail($sformatf(
              "%s: still in fallback %0d cycles after the event", where, fall - event_cycle));
  end else if (fall - event_cycle < longint'(sweeps) * sweep4_cycles() - TIMING_DEFAULT.trefi) begin
    test_fail($sformatf(
              "%s: fallback left after %0d cycles, %0d clean sweeps take %0d",
              where,
              fall - event_cycle,
              sweeps,
              longint'(sweeps) * sweep4_cycles()
              ));
  end else if (fall - event_cycle > longint'(sweeps + 1) * sweep4_cycles() + 2 * RET_POLL) begin
    test_fail($sformatf(
              "%s: fallback left only after %0d cycles, %0d clean sweeps take %0d",
              where,
              fall - event_cycle,
              sweeps,
              longint'(sweeps) * sweep4_cycles()
              ));
  end
  wait_cycles(TIMING_DEFAULT.trefi);
  ret_expect_rate(temp_shift(), $sformatf("%s, after fallback", where));
endtask

task automatic ret_clear_counts(ret_mode_e mode, logic fallback);
  reg_write(REG_RET_STATUS, 32'h8000_0000);
  ret_expect_counts(no_counts(), "after CLEAR");
  ret_expect_status(fallback, CAUSE_NONE, mode, "after CLEAR");
endtask

// a named frame, and the cycle its last nibble leaves the base die
task automatic ret_frame(int unsigned pc, int unsigned bank, int unsigned row, output longint done);
  longint start;
  start = cycle;
  dev_send_frame(pc, bank, row, 1'b0);
  while (dev_frames_queued(pc) != 0 && cycle - start < 4000) @(posedge clk);
  done = cycle;
  if (dev_frames_queued(pc) != 0) begin
    test_fail($sformatf(
              "pc%0d: the base die sent no frame in 4000 cycles, method %0d",
              pc,
              (pc == 0) ? g_dev[0].u_dev.base_die_method() : g_dev[1].u_dev.base_die_method()
              ));
  end
endtask

function automatic int unsigned random_row();
  return $urandom_range((1 << ROW_BITS) - 1);
endfunction

// a REF held by busy, all-bank mode, so no ACT can serve an entry meanwhile
task automatic ret_hold_refresh(int unsigned pc, int unsigned held);
  longint seen;
  longint start;
  seen  = ret_refresh_cycle[pc];
  start = cycle;
  device_extend_busy(pc, held);
  while (ret_refresh_cycle[pc] == seen && cycle - start < 20000) @(posedge clk);
  if (ret_refresh_cycle[pc] == seen) test_fail($sformatf("pc%0d: no refresh in 20000 cycles", pc));
endtask

// outside busy mode a busy timeout is logged by refresh and raises its interrupt, with no fallback
task automatic ret_busy_timeout_outside(int unsigned pc);
  logic [31:0] earlier;
  logic [31:0] later;
  logic [31:0] status;
  ret_status_view_t view;
  ret_read_status(view);
  reg_read(ref_stat(pc, 2), earlier);
  reg_write(REG_REF_LIMIT, {16'd60, 16'd400});
  dev_set_busy_limit(60);
  ret_hold_refresh(pc, TIMING_DEFAULT.trfc + 100);
  wait_cycles(1000);
  reg_write(REG_REF_LIMIT, {16'd400, 16'd400});
  dev_set_busy_limit(400);
  reg_read(ref_stat(pc, 2), later);
  reg_read(REG_IRQ_STATUS, status);
  if (later[15:0] != earlier[15:0] + 16'd1 || !status[2+pc]) begin
    test_fail($sformatf(
              "busy timeout in mode %0d: BUSY_TIMEOUT_COUNT %0d to %0d, IRQ_STATUS %h",
              view.mode,
              earlier[15:0],
              later[15:0],
              status
              ));
  end
  reg_write(REG_IRQ_STATUS, 32'h0000_000c);
  ret_expect_status(1'b0, CAUSE_NONE, view.mode, "busy timeout outside busy mode");
  ret_expect_counts(no_counts(), "busy timeout outside busy mode");
  ret_expect_irq(1'b0, "busy timeout outside busy mode");
endtask

task automatic test_ret_fallback(string cause);
  ret_counts_t expected;
  ret_cause_e first;
  longint done;
  longint event_cycle;
  int unsigned pc;
  int unsigned sweeps;
  bit all_bank;
  sweeps = $urandom_range(2, 1);
  pc = $urandom_range(1);
  all_bank = cause inside {"overflow", "missed", "busy_timeout"};
  wait_init();
  ret_enable_irq();
  if (all_bank) set_all_bank_refresh();
  ret_setup_scaled(sweeps);
  expected = no_counts();
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 6);
    begin
      if (cause != "busy_timeout") ret_change(RET_MSG);
      else begin
        ret_busy_timeout_outside(pc);
        ret_change(RET_BUSY);
      end

      // frames that set the expected sequence number
      for (int n = 0; n < 3 && cause != "busy_timeout"; n++) begin
        ret_frame(0, $urandom_range(NUM_BANKS - 1), random_row(), done);
        ret_frame(1, $urandom_range(NUM_BANKS - 1), random_row(), done);
      end
      wait_cycles(2000);
      ret_expect_clean(cause == "busy_timeout" ? RET_BUSY : RET_MSG, "before the event");
      case (cause)
        "crc": begin
          dev_inject_crc(pc);
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          event_cycle = done;
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          expected.crc = 1;
          expected.seq_gap = 1;
          first = CAUSE_CRC;
        end
        "strobe_gap": begin
          // a gap of four cycles is allowed, one of five discards the frame
          dev_inject_gap(pc, 4);
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          wait_cycles(200);
          ret_expect_clean(RET_MSG, "after a strobe gap of 4 cycles");
          dev_inject_gap(pc, 5);
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          event_cycle = done;
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          expected.crc = 1;
          expected.seq_gap = 1;
          first = CAUSE_CRC;
        end
        "seq_gap": begin
          dev_inject_drop(pc);
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          event_cycle = done;
          expected.seq_gap = 1;
          first = CAUSE_SEQ_GAP;
        end
        "overflow": begin
          // 70 frames into a queue of 64 while a REF is held, so six are dropped
          reg_write(REG_REF_LIMIT, {16'd4000, 16'd400});
          dev_set_busy_limit(4000);
          ret_hold_refresh(pc, 1000);
          for (int n = 0; n < DLQ_DEPTH + 6; n++) begin
            dev_send_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), 1'b0);
          end
          sb_wait_quiet();
          event_cycle = cycle;
          if (event_cycle - ret_refresh_cycle[pc] > 1000) begin
            test_fail("overflow: the frames outlasted the held REF");
          end
          expected.overflow = 6;
          first = CAUSE_OVERFLOW;
        end
        "missed": begin
          reg_write(REG_REF_LIMIT, {16'd4000, 16'd400});
          dev_set_busy_limit(4000);
          reg_write(REG_RET_WINDOW, 32'd300);
          reg_write(REG_RET_URGENT, 32'd100);
          ret_hold_refresh(pc, 1000);
          ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
          event_cycle = done + 300;
          expected.missed = 1;
          first = CAUSE_MISSED;
        end
        default: begin
          reg_write(REG_REF_LIMIT, {16'd60, 16'd400});
          dev_set_busy_limit(60);
          ret_hold_refresh(pc, TIMING_DEFAULT.trfc + 100);
          event_cycle = cycle + TIMING_DEFAULT.trfc + 60;
          expected.busy_timeout = 1;
          first = CAUSE_BUSY;
        end
      endcase
      wait_cycles(1500);
      if (cause inside {"overflow", "missed", "busy_timeout"}) begin
        reg_write(REG_REF_LIMIT, {16'd400, 16'd400});
        dev_set_busy_limit(400);
        reg_write(REG_RET_WINDOW, ret_window);
        reg_write(REG_RET_URGENT, 32'd500);
      end
      ret_expect_counts(expected, $sformatf("after %s", cause));
      ret_expect_status(1'b1, first, cause == "busy_timeout" ? RET_BUSY : RET_MSG, $sformatf(
                        "after %s", cause));
      ret_expect_irq(1'b1, cause);
      ret_expect_exit(event_cycle, sweeps, cause);
      ret_expect_irq(1'b0, $sformatf("%s, after the exit", cause));
      ret_expect_counts(expected, $sformatf("after the exit from %s", cause));
      ret_clear_counts(cause == "busy_timeout" ? RET_BUSY : RET_MSG, 1'b0);
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
endtask

// a second event in fallback restarts the count of clean sweeps
task automatic test_ret_fallback_restart();
  ret_counts_t expected;
  longint done;
  longint second;
  wait_init();
  ret_enable_irq();
  ret_setup_scaled(2);
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 6);
    begin
      ret_change(RET_MSG);
      ret_frame(0, 1, random_row(), done);
      ret_frame(1, 2, random_row(), done);
      dev_inject_drop(0);
      ret_frame(0, 3, random_row(), done);
      ret_frame(0, 4, random_row(), done);
      wait_cycles(50);
      ret_expect_irq(1'b1, "first gap");
      wait_cycles(sweep4_cycles() * 3 / 2);
      dev_inject_crc(1);
      ret_frame(1, 5, random_row(), done);
      second = done;
      ret_frame(1, 6, random_row(), done);
      expected = no_counts();
      expected.seq_gap = 2;
      expected.crc = 1;
      wait_cycles(200);
      ret_expect_counts(expected, "after two events");
      ret_expect_status(1'b1, CAUSE_SEQ_GAP, RET_MSG, "after two events");
      ret_expect_irq(1'b0, "second event in fallback");
      ret_expect_exit(second, 2, "restart");
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
endtask

// the base die's frames, counted by the reference receiver; STRAY is left to the stray test
task automatic sb_wait_quiet();
  longint start;
  start = cycle;
  while (dev_frames_queued(0) + dev_frames_queued(1) != 0 && cycle - start < 4000) @(posedge clk);
  if (cycle - start >= 4000) test_fail("sideband: frames still queued after 4000 cycles");
  wait_cycles(20);
endtask

task automatic sb_expect(int unsigned pc, int unsigned good, int unsigned bad, int unsigned gaps,
                         string where);
  if (sb_good[pc] != good || sb_bad[pc] != bad || sb_gaps[pc] != gaps) begin
    test_fail($sformatf(
              "sideband %s: pc%0d %0d good, %0d bad, %0d gaps, expected %0d, %0d, %0d",
              where,
              pc,
              sb_good[pc],
              sb_bad[pc],
              sb_gaps[pc],
              good,
              bad,
              gaps
              ));
  end
endtask

task automatic test_ret_sideband_selfcheck();
  int unsigned pc;
  if (sb_crc(40'h31_3233_3435) != 8'hcb) test_fail("sideband: CRC-8 of \"12345\" is not cb");
  if (sb_crc(40'ha1_0018_0005) != 8'h79) test_fail("sideband: CRC-8 of a frame body is not 79");
  wait_init();
  pc = $urandom_range(1);
  for (int n = 0; n < 3; n++) dev_send_frame(pc, 3, 5, 1'b1);
  sb_wait_quiet();
  sb_expect(pc, 3, 0, 0, "three frames");
  dev_inject_crc(pc);
  dev_send_frame(pc, 1, 2, 1'b1);
  dev_send_frame(pc, 1, 2, 1'b1);
  sb_wait_quiet();
  sb_expect(pc, 4, 1, 1, "a CRC error");
  dev_inject_drop(pc);
  dev_send_frame(pc, 1, 2, 1'b1);
  dev_send_frame(pc, 1, 2, 1'b1);
  sb_wait_quiet();
  sb_expect(pc, 5, 1, 2, "a dropped frame");
  dev_inject_gap(pc, 4);
  dev_send_frame(pc, 1, 2, 1'b1);
  sb_wait_quiet();
  sb_expect(pc, 6, 1, 2, "a strobe gap of 4");
  dev_inject_gap(pc, 5);
  dev_send_frame(pc, 1, 2, 1'b1);
  dev_send_frame(pc, 1, 2, 1'b1);
  sb_wait_quiet();
  sb_expect(pc, 7, 2, 3, "a strobe gap of 5");
  dev_send_frame(pc, 1, 2, 1'b1, 1'b1);
  sb_wait_quiet();
  sb_expect(pc, 7, 3, 3, "a frame of another type");
  sb_expect(1 - pc, 0, 0, 0, "the other lane");
  sb_report("selfcheck");
  random_traffic(100, 16, 4, 4, 50);
  wait_idle();
endtask

// the base die's method set by an MR15 step of the initialization sequence
task automatic ret_init_method(ret_mode_e mode);
  init_step_t steps[5];
  force phy_init_done = 1'b0;
  wait_cycles(2);
  steps[0] = '{op: INIT_PREA, mr: 4'd0, value: 8'd0, wait_cycles: 16'd2};
  steps[1] = '{op: INIT_MRS, mr: RET_MR, value: 8'(mode), wait_cycles: 16'd0};
  steps[2] = '{op: INIT_REF, mr: 4'd0, value: 8'd0, wait_cycles: 16'd0};
  steps[3] = '{op: INIT_REF, mr: 4'd0, value: 8'd0, wait_cycles: 16'd0};
  steps[4] = '{op: INIT_WAIT, mr: 4'd0, value: 8'd0, wait_cycles: 16'd16};
  foreach (steps[i]) reg_write(REG_INIT_STEP0 + APB_ADDR_W'(4 * i), 32'(steps[i]));
  reg_write(REG_INIT_CTRL, 32'd5);
  release phy_init_done;
  wait_init();
  ret_expect_mr15(mode, "initialization");
endtask

// busy mode needs nothing of the retention unit but honouring busy, so it runs on any design
task automatic test_ret_busy_model();
  int unsigned appended[NUM_PC];
  ret_init_method(RET_BUSY);
  ret_scale = 128;
  set_device_scale(ret_scale);
  ret_add_population(100);
  for (int pc = 0; pc < NUM_PC; pc++) appended[pc] = dev_rows_appended(pc);
  ret_run(3 * weak_cycles());
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("busy model: pc%0d %0d appended refreshes", pc, dev_rows_appended(pc) - appended[pc]);
    if (dev_rows_appended(pc) == appended[pc]) test_fail($sformatf("pc%0d: nothing appended", pc));
    if (dev_frames_sent(pc) != 0) test_fail($sformatf("pc%0d: frames in busy mode", pc));
  end
  if (dev_retention_violations() != 0) test_fail("busy model: weak rows lost");
endtask

// the message rate of a 10 % population at 1X against the rate the specification derives,
// 3 * p * NUM_BANKS * rows / 8192 frames per tREFI
task automatic test_ret_message_rate();
  int unsigned frames[NUM_PC];
  int unsigned intervals;
  real expected;
  real rate;
  if (!$value$plusargs("INTERVALS=%d", intervals)) intervals = 20;
  ret_init_method(RET_MSG);
  ret_add_population(100);
  for (int pc = 0; pc < NUM_PC; pc++) frames[pc] = dev_frames_sent(pc);
  wait_cycles(intervals * TIMING_DEFAULT.trefi);
  expected = 3.0 * 0.1 * real'(NUM_BANKS) * real'(1 << ROW_BITS) / real'(SWEEP_REFRESHES);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    rate = real'(dev_frames_sent(pc) - frames[pc]) / real'(intervals);
    figure($sformatf("ret_message_rate_pc%0d", pc), rate, "frames_per_tREFI", $sformatf(
           "%0.1f", expected));
    if (rate < 0.8 * expected || rate > 1.3 * expected) begin
      test_fail($sformatf(
                "pc%0d: %0.1f frames per tREFI, the specification gives %0.1f", pc, rate, expected
                ));
    end
  end

  // no row has outlived its retention yet, and nothing will serve them from here
  g_dev[0].u_dev.clear_weak_rows();
  g_dev[1].u_dev.clear_weak_rows();
  random_traffic(100, 16, 4, 4, 50);
  wait_idle();
endtask

// weak rows that nobody serves must be reported, and only they
task automatic test_ret_checker_selfcheck();
  int unsigned bank[NUM_PC];
  int unsigned row[NUM_PC];
  int unsigned found;
  ret_init_method(RET_NONE);
  ret_scale = 128;
  set_device_scale(ret_scale);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    bank[pc] = $urandom_range(NUM_BANKS - 1);
    row[pc]  = random_row();
    write_line(16'h1, line_addr(pc, bank[pc], row[pc], 0));
  end

  // the write's precharge restores the row, so the phase is set after it, with the row closed
  wait_idle();
  wait_cycles(2000);
  for (int pc = 0; pc < NUM_PC; pc++) dev_add_weak_row(pc, bank[pc], row[pc], weak_cycles() - 1000);
  g_dev[0].u_dev.expect_violations(1'b1);
  g_dev[1].u_dev.expect_violations(1'b1);
  wait_cycles(1000 + 8 * TIMING_DEFAULT.trefi + 2000);
  g_dev[0].u_dev.final_check();
  g_dev[1].u_dev.final_check();
  found = dev_retention_violations();
  g_dev[0].u_dev.expect_violations(1'b0);
  g_dev[1].u_dev.expect_violations(1'b0);
  if (found != NUM_PC) begin
    test_fail($sformatf(
              "checker selfcheck: %0d retention reports for %0d lost weak rows", found, NUM_PC));
  end else begin
    $display("checker selfcheck: both unserved weak rows were reported");
  end

  // the decayed lines hold undefined data from here on
  g_dev[0].u_dev.clear_weak_rows();
  g_dev[1].u_dev.clear_weak_rows();
  g_dev[0].u_dev.u_store.violation_count = 0;
  g_dev[1].u_dev.u_store.violation_count = 0;
  for (int pc = 0; pc < NUM_PC; pc++) write_line(16'h2, line_addr(pc, bank[pc], row[pc], 0));
  wait_idle();
  random_traffic(100, 16, 4, 4, 50);
  wait_idle();
endtask

// frames outside message mode are stray
task automatic test_ret_stray();
  ret_counts_t expected;
  wait_init();
  ret_enable_irq();
  ret_setup_scaled();
  expected = no_counts();
  for (int n = 0; n < 3; n++)
    dev_send_frame(n % 2, $urandom_range(NUM_BANKS - 1), random_row(), 1'b1);
  dev_send_frame(0, 0, random_row(), 1'b1, 1'b1);
  wait_cycles(400);
  expected.stray = 4;
  ret_expect_counts(expected, "stray frames in mode none");
  ret_expect_status(1'b0, CAUSE_NONE, RET_NONE, "stray frames in mode none");
  ret_expect_irq(1'b0, "stray frames");
  ret_change(RET_BUSY);
  dev_send_frame(1, $urandom_range(NUM_BANKS - 1), random_row(), 1'b1);
  dev_send_frame(0, $urandom_range(NUM_BANKS - 1), random_row(), 1'b1);
  wait_cycles(400);
  expected.stray = 6;
  ret_expect_counts(expected, "stray frames in busy mode");
  ret_expect_status(1'b0, CAUSE_NONE, RET_BUSY, "stray frames in busy mode");
  random_traffic(200, 16, 4, 4, 50);
  wait_idle();
endtask

// every mode change along a path of modes, with weak rows at their worst phase
task automatic test_ret_changes();
  int unsigned away_from_message;
  string path;
  ret_mode_e mode;
  ret_mode_e next;
  longint phase;
  int unsigned bank;
  int unsigned row;
  if (!$value$plusargs("PATH=%s", path)) path = "01230";
  if (!$value$plusargs("PERMILLE=%d", ret_permille)) ret_permille = 10;
  wait_init();
  ret_setup_scaled();
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 6);
    begin
      mode = RET_NONE;
      away_from_message = 0;
      for (int step = 0; step < path.len(); step++) begin
        next = ret_mode_e'(path[step] - "0");
        if (next == mode) continue;

        // weak rows at the worst phase: the oldest the old method leaves them at the write
        if (mode inside {RET_BUSY, RET_MSG}) begin
          for (int pc = 0; pc < NUM_PC; pc++) begin
            bank  = $urandom_range(NUM_BANKS - 1);
            row   = random_row();
            phase = weak_cycles() - 3 * TIMING_DEFAULT.trefi - ret_window;
            dev_add_weak_row(pc, bank, row, phase);

            // a table takes it in the last slot, so the wheel reaches it last
            ret_rows.push_back('{pc: pc, bank: bank, row: row, slot: WHEEL_SLOTS - 1});
            $display("retention: pc%0d worst-phase row bank %0d row %0d at age %0d", pc, bank, row,
                     phase);
          end
        end

        // the wheel is stopped, so the table can be loaded for a change to it
        if (next == RET_TABLE) begin
          if (mode == RET_NONE) begin
            ret_rows.delete();
            for (int pc = 0; pc < NUM_PC; pc++) begin
              for (int n = 0; n < 24; n++) begin
                ret_entry_t entry;
                entry.pc   = pc;
                entry.bank = $urandom_range(NUM_BANKS - 1);
                entry.row  = random_row();
                entry.slot = $urandom_range(WHEEL_SLOTS - 1);
                ret_rows.push_back(entry);
              end
            end
          end
          ret_load_table(ret_rows);
        end

        if (mode == RET_NONE) begin
          if (next == RET_TABLE) ret_change(next, 1'b0, 1'b1);
          else ret_change(next, 1'b1, 1'b0);
        end else begin
          ret_change(next);
        end

        // a stack with weak rows cannot run without a method, so they leave when 4X ends
        if (next == RET_NONE) begin
          g_dev[0].u_dev.clear_weak_rows();
          g_dev[1].u_dev.clear_weak_rows();
          ret_rows.delete();
        end
        ret_run(weak_cycles());
        if (mode == RET_MSG) away_from_message++;
        ret_expect_clean(next, $sformatf("after the change to %0d", next),
                         NUM_PC * away_from_message);
        mode = next;
      end
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
endtask

// A population in the steady state of message mode: each row was refreshed by the sweep and
// since then announced once per weak retention, three times at most before the sweep comes back
// (Device rules; Retention, Deadlines). The time since each row's sweep refresh is spread evenly
// over the sweep rather than drawn, because a drawn population brings its frames in clusters,
// and at 1 % a window of a few dozen intervals saw from 0.6 to 1.1 times the steady rate.
// A quarter of the rows wait for the sweep. The others come due at even steps over one weak
// retention less the base die's lead, taking the three retentions after a sweep refresh in turn,
// so that no row is placed past the age at which its frame is sent. Positions that the sweep has
// not reached since the start are dated as a sweep at the temperature rate leaves them.
task automatic ret_add_steady_population(int unsigned permille);
  longint      target;
  longint      due;
  longint      since;
  longint      retention;
  longint      announce;
  longint      served;
  longint      phase;
  int unsigned passed;
  bit          taken     [longint];
  ret_entry_t  entry;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    target = longint'(NUM_BANKS) * longint'(1 << ROW_BITS) * longint'(permille) / 1000 /
        longint'(ret_scale);
    due = target - target / 4;
    if (pc == 0) begin
      retention = g_dev[0].u_dev.weak_retention();
      announce  = g_dev[0].u_dev.announce_age();
      g_dev[0].u_dev.settle_sweep();
    end else begin
      retention = g_dev[1].u_dev.weak_retention();
      announce  = g_dev[1].u_dev.announce_age();
      g_dev[1].u_dev.settle_sweep();
    end
    taken.delete();
    passed = 0;
    for (longint added = 0; added < target;) begin
      if (added < due) begin
        since = (added % 3) * retention + (2 * added + 1) * announce / (2 * due);
      end else begin
        since = 3 * retention + (2 * (added - due) + 1) * retention / (2 * (target - due));
      end
      entry.pc   = pc;
      entry.bank = $urandom_range(NUM_BANKS - 1);
      entry.row  = dev_swept_row(pc, entry.bank, since);
      entry.slot = $urandom_range(WHEEL_SLOTS - 1);
      if (taken.exists(longint'(entry.bank) * 65536 + longint'(entry.row))) continue;

      // A row that host traffic opened since its sweep refresh is passed over, because it comes
      // due later than its step. Streams open every row of some positions, so a step takes such
      // a row after a few draws.
      if (dev_opened_since_sweep(pc, entry.bank, entry.row) && passed < 4 * NUM_BANKS) begin
        passed++;
        continue;
      end
      passed = 0;
      taken[longint'(entry.bank)*65536+longint'(entry.row)] = 1'b1;
      since = dev_row_age(pc, entry.bank, entry.row);
      served = since / retention;
      if (served > 3) served = 3;
      phase = since - served * retention;

      // the sweep's whole intervals can carry a row just past the age of its announcement
      if (served < 3 && phase >= announce) phase = announce - 1;
      dev_add_weak_row(pc, entry.bank, entry.row, phase);
      ret_rows.push_back(entry);
      added++;
    end
  end
  $display("retention: %0d weak rows (%0d permille, scale %0d) in the steady state at cycle %0d",
           ret_rows.size(), permille, ret_scale, cycle);
endtask

// DR-10: message mode at the largest geometry with 10 % weak rows, the window under its bound.
// The bound holds at the steady message rate, 3 * p * NUM_BANKS * rows / 8192 frames per tREFI
// (Retention, Deadlines), so the population is placed in the steady state after a whole sweep at
// 1X. Right after a 4X sweep every weak row comes due within one weak retention and the rate is
// a third higher for three weak retentions, above the bound's rate. The base die must send the
// specification's rate, neither more nor less. The scale is 128 unless +RET_SCALE is given.
task automatic test_ret_dr10();
  longint sweep;
  if (NUM_BANKS != 32 || ROW_BITS != 16) test_fail("dr10 runs at 32 banks of 65,536 rows");
  if (!$value$plusargs("PERMILLE=%d", ret_permille)) ret_permille = 100;
  wait_init();
  set_all_bank_refresh();
  ret_configure(ret_run_scale(), 1000, 300, 11, 2);
  ret_change(RET_MSG);

  // a sweep at 1X, and the 16 intervals that the reset limits of pull-in and postponement add
  sweep = longint'(SWEEP_REFRESHES / ret_scale) * longint'(TIMING_DEFAULT.trefi);
  wait_cycles(sweep + 16 * longint'(TIMING_DEFAULT.trefi));
  ret_add_steady_population(ret_permille);

  // The rate is measured from one sweep after the rows are placed. The placed rows were restored
  // as soon as their frames were sent, and the sweep falls behind while the refresh engine moves
  // from the pull-in of the idle wait to postponement under load, so both delay the frames of
  // the first sweep. At a scale of 256 they cut the rate by about a tenth.
  fork
    ret_run(sweep + 3 * weak_cycles());
    begin
      wait_cycles(sweep);
      ret_rate_start();
      wait_cycles(3 * weak_cycles());
      ret_rate_stop();
      ret_expect_rate_window("ret_dr10", ret_permille, 1'b1);
    end
  join
  ret_expect_dlq_peak(1'b1, "dr10");
  ret_expect_clean(RET_MSG, "dr10");
endtask

// DR-11: a full table of 8,192 entries
task automatic test_ret_dr11();
  ret_entry_t entry;
  bit used[int unsigned];
  bit slverr;
  int unsigned key;
  wait_init();
  ret_configure(32, 2000, 500, 47, 2);
  u_apb.write(REG_RET_TABLE_LEN, WRT_DEPTH + 1, slverr);
  if (!slverr) test_fail("RET_TABLE_LEN above 8192 accepted");
  ret_rows.delete();
  while (ret_rows.size() < WRT_DEPTH) begin
    entry.pc = $urandom_range(1);
    entry.bank = $urandom_range(NUM_BANKS - 1);
    entry.row = random_row();
    entry.slot = ret_rows.size() % WHEEL_SLOTS;
    key = (entry.pc << 21) | (entry.bank << 16) | entry.row;
    if (used.exists(key)) continue;
    used[key] = 1'b1;
    ret_rows.push_back(entry);
  end
  ret_load_table(ret_rows);
  ret_change(RET_TABLE, 1'b0, 1'b1);
  ret_run(2 * revolution_cycles());
  ret_expect_dlq_peak(1'b1, "dr11");
  ret_expect_clean(RET_TABLE, "dr11");
endtask

// RC-4: weak rows under 2X and 4X, in table mode and in fallback
task automatic ret_set_temperature(logic [1:0] code);
  temp_rate = code;
  set_device_rate(code);
  wait_cycles(2000);
  ret_expect_rate(shift_of(code), $sformatf("temperature code %0d", code));
endtask

task automatic test_ret_temperature(ret_mode_e mode, bit fallback);
  longint event_cycle;
  int unsigned runs;
  if (!$value$plusargs("PERMILLE=%d", ret_permille)) ret_permille = 10;
  if (!$value$plusargs("RUNS=%d", runs)) runs = 2;
  wait_init();
  dev_set_guard(4);
  ret_enable_irq();
  ret_setup_scaled(1);
  if (mode == RET_TABLE) begin
    for (int n = 0; n < 48; n++) begin
      ret_entry_t entry;
      entry.pc   = n % 2;
      entry.bank = $urandom_range(NUM_BANKS - 1);
      entry.row  = random_row();
      entry.slot = $urandom_range(WHEEL_SLOTS - 1);
      ret_rows.push_back(entry);
    end
    ret_load_table(ret_rows);
  end
  ret_change(mode, mode != RET_TABLE, mode == RET_TABLE);
  for (int code = 1; code <= 2; code++) begin
    ret_set_temperature(2'(code));
    if (fallback) begin
      reg_write(REG_REF_LIMIT, {16'd40, 16'd400});
      dev_set_busy_limit(40);
      ret_hold_refresh(0, TIMING_DEFAULT.trfcpb + 60);
      event_cycle = cycle + TIMING_DEFAULT.trfcpb + 40;
      wait_cycles(300);
      reg_write(REG_REF_LIMIT, {16'd400, 16'd400});
      dev_set_busy_limit(400);
      wait_cycles(TIMING_DEFAULT.trefi);
      ret_expect_exit(event_cycle, 1, $sformatf("fallback at code %0d", code));
      reg_write(REG_RET_STATUS, 32'h8000_0000);
      reg_write(REG_IRQ_STATUS, 32'h1 << RET_IRQ_BIT);
    end else begin
      ret_run(runs * (mode == RET_TABLE ? revolution_cycles() : weak_cycles()));
    end
    if (dev_retention_violations() != 0) begin
      test_fail($sformatf(
                "temperature code %0d: %0d retention violations", code, dev_retention_violations()
                ));
    end
  end
  ret_set_temperature(2'd0);
  ret_run(weak_cycles());
  ret_expect_clean(mode, "after the temperature steps");
endtask

// a switch to 4X with refreshes owed, in table mode
task automatic test_ret_4x_owed();
  logic [31:0] data;
  int unsigned owed;
  ret_permille = 10;
  wait_init();
  dev_set_guard(4);
  ret_setup_scaled();
  for (int n = 0; n < 48; n++) begin
    ret_entry_t entry;
    entry.pc   = n % 2;
    entry.bank = $urandom_range(NUM_BANKS - 1);
    entry.row  = random_row();
    entry.slot = $urandom_range(WHEEL_SLOTS - 1);
    ret_rows.push_back(entry);
  end
  ret_load_table(ret_rows);
  ret_change(RET_TABLE, 1'b0, 1'b1);

  // a stream of row hits keeps refreshes postponed
  set_open_page();
  owed = 0;
  u_axi.set_gaps(0, 0, 0, 0, 0);
  for (int round = 0; round < 40 && owed == 0; round++) begin
    for (int i = 0; i < 64; i++)
    u_axi.push_ar(make_cmd(random_id(8), AXI_ADDR_W'(i) << 12, 63, 6, AXI_BURST_INCR));
    wait_cycles(3000);
    reg_read(ref_stat(0, 0), data);
    owed = data[4:0];
  end
  $display("retention: %0d refreshes owed on pc0 at the rise to 4X, cycle %0d", owed, cycle);
  if (owed == 0) test_fail("4X with refreshes owed: no refresh was owed when the rate rose");
  temp_rate = 2'd2;
  set_device_rate(2'd2);
  corner_expect_rise_with_owed(owed);
  wait_idle();
  ret_run(2 * revolution_cycles());
  temp_rate = 2'd0;
  set_device_rate(2'd0);
  ret_run(weak_cycles());
  ret_expect_clean(RET_TABLE, "4X with refreshes owed");
endtask

task automatic ret_expect_act(int unsigned pc, int unsigned bank, int unsigned row,
                              longint timeout);
  longint start;
  start = cycle;
  while (cycle - start < timeout) begin
    @(negedge clk);
    if (phy_row_cmd[pc].op == ROW_ACT && phy_row_cmd[pc].bank == 5'(bank) &&
        phy_row_cmd[pc].row == 16'(row)) begin
      return;
    end
  end
  test_fail(
      $sformatf(
      "pc%0d: no ACT of bank %0d row %0d within %0d cycles of its frame", pc, bank, row, timeout));
endtask

// DR-2, weak-row half: an urgent PRE to a bank with a stream of hits
task automatic test_ret_dr2();
  longint done;
  longint acts;
  int unsigned rounds;
  int unsigned bank;
  int unsigned row;
  wait_init();
  set_open_page();
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
  ret_configure(ret_run_scale(), 300, 250, 11, 2);
  ret_change(RET_MSG);
  u_axi.set_gaps(0, 0, 0, 0, 0);
  for (int round = 0; round < rounds; round++) begin
    bank = $urandom_range(NUM_BANKS - 1);
    row  = random_row();
    for (int slot = 0; slot < DATA_SLOTS; slot++) begin
      read_line(random_id(4), line_addr(round % 2, bank, row, slot));
      if (slot % 4 == 0) write_line(random_id(4), line_addr(round % 2, bank, row, slot));
    end
    wait_cycles($urandom_range(40, 10));
    ret_frame(round % 2, bank, row ^ 1, done);
    ret_expect_act(round % 2, bank, row ^ 1, 400);
    wait_idle();
  end
  ret_expect_clean(RET_MSG, "dr2");
endtask

// a CRC error while busy stretches a REF
task automatic test_ret_crc_stretched();
  ret_counts_t expected;
  longint done;
  wait_init();
  set_all_bank_refresh();
  ret_setup_scaled(1);
  reg_write(REG_REF_LIMIT, {16'd1000, 16'd400});
  dev_set_busy_limit(1000);
  ret_change(RET_MSG);
  ret_frame(0, 1, random_row(), done);
  ret_frame(1, 1, random_row(), done);
  u_axi.set_gaps(20, 20, 20, 10, 10);
  random_traffic(100, 16, 4, 4, 50);
  ret_hold_refresh(1, 600);
  dev_inject_crc(1);
  ret_frame(1, 2, random_row(), done);
  if (done - ret_refresh_cycle[1] > TIMING_DEFAULT.trfc + 600)
    test_fail("crc_stretched: the frame ended after the stretched REF");
  ret_frame(1, 3, random_row(), done);
  wait_idle();
  wait_cycles(800);
  expected = no_counts();
  expected.crc = 1;
  expected.seq_gap = 1;
  ret_expect_counts(expected, "CRC error in a stretched REF");
  ret_expect_status(1'b1, CAUSE_CRC, RET_MSG, "CRC error in a stretched REF");
  corner_expect_stretched_fallback(1);
  random_traffic(200, 16, 4, 4, 50);
  wait_idle();
endtask

// a weak row whose deadline comes while it is open with queued hits
task automatic test_ret_open_row();
  longint done;
  int unsigned bank;
  int unsigned row;
  int unsigned pc;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
  wait_init();
  set_open_page();
  ret_setup_scaled();
  ret_change(RET_MSG);

  // host reads restore the row, so the base die may never announce it; a frame is also sent
  // for it while the stream keeps it open, and its deadline comes before the stream ends
  reg_write(REG_RET_WINDOW, 32'd600);
  reg_write(REG_RET_URGENT, 32'd300);
  u_axi.set_gaps(0, 0, 0, 0, 0);
  for (int round = 0; round < rounds; round++) begin
    pc   = round % 2;
    bank = $urandom_range(NUM_BANKS - 1);
    row  = random_row();

    // the base die announces the row at the next refresh of its bank
    dev_add_weak_row(pc, bank, row, weak_cycles() - 2 * TIMING_DEFAULT.trefi - ret_window);
    for (int n = 0; n < 8; n++) begin
      for (int slot = 0; slot < DATA_SLOTS; slot++) begin
        read_line(random_id(4), line_addr(pc, bank, row, slot));
      end
      if (n == 1) dev_send_frame(pc, bank, row, 1'b0);
      wait_cycles(200);
    end
    wait_idle();
  end
  wait_cycles(2 * ret_window);
  if (dev_frames_sent(0) + dev_frames_sent(1) == 0) test_fail("open weak rows: no frame was sent");
  corner_expect_open_frames("open weak rows");
  ret_expect_clean(RET_MSG, "open weak rows");
endtask

// a reset in mid-traffic with frames in flight, and an access in the first cycle after it
task automatic test_ret_reset();
  ret_counts_t counts;
  ret_status_view_t view;
  longint done;
  wait_init();
  ret_setup_scaled();
  ret_change(RET_MSG);
  fork
    begin
      u_axi.set_gaps(10, 10, 10, 30, 30);
      random_traffic(400, 16, 4, 6, 50);
    end
    begin
      for (int n = 0; n < 20; n++) begin
        dev_send_frame(n % 2, $urandom_range(NUM_BANKS - 1), random_row(), 1'b0);
      end
      wait_cycles($urandom_range(2500, 300));
    end
  join_any
  disable fork;
  reset_and_first_access($urandom_range(20, 2));

  // the device keeps its method, so its frames are stray until the change is made again
  ret_read_status(view);
  if (view.mode !== RET_NONE || view.fallback !== 1'b0 || view.changing !== 1'b0) begin
    test_fail($sformatf(
              "reset: RET_STATUS mode %0d fallback %0b changing %0b",
              view.mode,
              view.fallback,
              view.changing
              ));
  end
  reg_expect(REG_RET_CTRL, 32'h0, "RET_CTRL after reset");
  sb_wait_quiet();
  dev_send_frame(0, 1, random_row(), 1'b0);
  dev_send_frame(1, 1, random_row(), 1'b0);
  wait_cycles(200);
  ret_read_counts(counts);
  $display("reset: %s after the reset", counts_text(counts));
  if (counts.stray == 0 || counts.crc != 0 || counts.seq_gap != 0) begin
    test_fail($sformatf("reset: %s, expected stray frames only", counts_text(counts)));
  end
  wait_init();
  ret_setup_scaled();
  ret_change(RET_MSG);
  ret_frame(0, 2, random_row(), done);
  ret_frame(1, 2, random_row(), done);
  u_axi.set_gaps(10, 10, 10, 30, 30);
  random_traffic(300, 16, 4, 6, 50);
  wait_idle();
  ret_expect_status(1'b0, CAUSE_NONE, RET_MSG, "after the reset");
endtask

// performance: bandwidth lost to weak rows in message mode at the default geometry
task automatic ret_perf_setup(output int unsigned permille);
  if (!$value$plusargs("PERMILLE=%d", permille)) permille = 10;
  if (NUM_BANKS != 16 || ROW_BITS != 14) test_fail("retention perf runs at the default geometry");
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_init();

  // the sweep register is cut only to make the change short, retention stays at 1X
  ret_scale = 1;
  ret_intervals = 16;
  ret_window = 25000;
  reg_write(REG_RET_SWEEP, ret_intervals);
  ret_change(RET_MSG);
  ret_intervals = SWEEP_REFRESHES;
endtask

// the window of each measurement also gives the frame rate
task automatic ret_measure_random(logic [AXI_ADDR_W-1:0] lines[$], output real percent);
  longint start_lines;
  longint start_cycle;
  longint window_lines;
  real bound;
  bound = 2.0 * 4.0 / real'(TIMING_DEFAULT.tfaw);
  start_lines = r_beats;
  foreach (lines[i]) read_line(random_id(64), lines[i]);
  while (r_beats - start_lines < lines.size() / 10) @(posedge clk);
  start_cycle  = cycle;
  window_lines = r_beats;
  ret_rate_start();
  while (r_beats - start_lines < lines.size() * 9 / 10) @(posedge clk);
  percent = 100.0 * real'(r_beats - window_lines) / real'(cycle - start_cycle) / bound;
  ret_rate_stop();
  wait_idle();
endtask

task automatic ret_measure_stream(int unsigned bursts, int unsigned first, output real percent);
  longint total;
  longint start_beats;
  longint start_cycle;
  longint stop_beats;
  total = longint'(bursts) * 64;
  start_beats = r_beats;
  for (int i = 0; i < bursts; i++) begin
    u_axi.push_ar(make_cmd(AXI_ID_W'(i % 8), AXI_ADDR_W'(first + i) << 12, 63, 6, AXI_BURST_INCR));
  end
  while (r_beats - start_beats < total / 10) @(posedge clk);
  start_cycle = cycle;
  stop_beats  = r_beats;
  ret_rate_start();
  while (r_beats - start_beats < total * 9 / 10) @(posedge clk);
  percent = 100.0 * real'(r_beats - stop_beats) / real'(cycle - start_cycle);
  ret_rate_stop();
  wait_idle();
endtask

task automatic ret_report_loss(string name, real base, real with_weak, int unsigned permille);
  real loss;
  real target;
  int unsigned frames;
  target = (permille <= 10) ? 1.0 : 4.0;
  loss   = 100.0 * (base - with_weak) / base;
  frames = dev_frames_sent(0) + dev_frames_sent(1);
  $display("%s: %0.2f without weak rows, %0.2f with %0d permille, %0d frames", name, base,
           with_weak, permille, frames);
  figure($sformatf("%s_%0dpct_base", name, permille / 10), base, "%", "none");
  figure($sformatf("%s_%0dpct_weak", name, permille / 10), with_weak, "%", "none");
  figure($sformatf("%s_%0dpct_loss", name, permille / 10), loss, "%", $sformatf("<=%0.0f", target));
  if (frames == 0) test_fail($sformatf("%s: no frame was sent", name));
  if (loss > target) begin
    test_fail(
        $sformatf(
        "%s: %0.2f %% lost to %0d permille weak rows, target %0.0f %%", name, loss, permille, target
        ));
  end
  ret_expect_rate_window($sformatf("%s_%0dpct", name, permille / 10), permille, 1'b0);
endtask

task automatic test_perf_ret_rand();
  logic [AXI_ADDR_W-1:0] lines[$];
  int unsigned permille;
  real base;
  real with_weak;
  ret_perf_setup(permille);
  for (int i = 0; i < 20000; i++) lines.push_back(random_line());
  ret_measure_random(lines, base);
  ret_add_steady_population(permille);
  ret_measure_random(lines, with_weak);
  ret_report_loss("ret_msg_random_read", base, with_weak, permille);
  ret_expect_clean(RET_MSG, "perf");
endtask

task automatic test_perf_ret_seq();
  int unsigned permille;
  real base;
  real with_weak;
  ret_perf_setup(permille);
  ret_measure_stream(384, 0, base);
  ret_add_steady_population(permille);
  ret_measure_stream(384, 0, with_weak);
  ret_report_loss("ret_msg_seq_read", base, with_weak, permille);
  ret_expect_clean(RET_MSG, "perf");
endtask

task automatic run_retention_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "ret_sideband_selfcheck": fork begin test_random_start(); test_ret_sideband_selfcheck(); end join
    "ret_busy_model": fork begin test_random_start(); test_ret_busy_model(); end join
    "ret_checker_selfcheck": fork begin test_random_start(); test_ret_checker_selfcheck(); end join
    "ret_message_rate": fork begin test_random_start(); test_ret_message_rate(); end join
    "ret_mode_none": fork begin test_random_start(); test_ret_mode_none(); end join
    "ret_mode_busy": fork begin test_random_start(); test_ret_mode(RET_BUSY); end join
    "ret_mode_message": fork begin test_random_start(); test_ret_mode(RET_MSG); end join
    "ret_mode_table": fork begin test_random_start(); test_ret_mode(RET_TABLE); end join
    "ret_fallback_crc": fork begin test_random_start(); test_ret_fallback("crc"); end join
    "ret_fallback_strobe_gap": fork begin test_random_start(); test_ret_fallback("strobe_gap"); end join
    "ret_fallback_seq_gap": fork begin test_random_start(); test_ret_fallback("seq_gap"); end join
    "ret_fallback_overflow": fork begin test_random_start(); test_ret_fallback("overflow"); end join
    "ret_fallback_missed": fork begin test_random_start(); test_ret_fallback("missed"); end join
    "ret_fallback_busy_timeout": fork begin test_random_start(); test_ret_fallback("busy_timeout"); end join
    "ret_fallback_restart": fork begin test_random_start(); test_ret_fallback_restart(); end join
    "ret_stray": fork begin test_random_start(); test_ret_stray(); end join
    "ret_changes": fork begin test_random_start(); test_ret_changes(); end join
    "ret_dr10": fork begin test_random_start(); test_ret_dr10(); end join
    "ret_dr11": fork begin test_random_start(); test_ret_dr11(); end join
    "ret_temp_table": fork begin test_random_start(); test_ret_temperature(RET_TABLE, 1'b0); end join
    "ret_temp_message": fork begin test_random_start(); test_ret_temperature(RET_MSG, 1'b0); end join
    "ret_temp_fallback": fork begin test_random_start(); test_ret_temperature(RET_BUSY, 1'b1); end join
    "ret_4x_owed": fork begin test_random_start(); test_ret_4x_owed(); end join
    "ret_dr2": fork begin test_random_start(); test_ret_dr2(); end join
    "ret_crc_stretched": fork begin test_random_start(); test_ret_crc_stretched(); end join
    "ret_open_row": fork begin test_random_start(); test_ret_open_row(); end join
    "ret_reset": fork begin test_random_start(); test_ret_reset(); end join
    "perf_ret_rand": fork begin test_random_start(); test_perf_ret_rand(); end join
    "perf_ret_seq": fork begin test_random_start(); test_perf_ret_seq(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
