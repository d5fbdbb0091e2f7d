// ACTs of watched rows on the pins, keyed by lane, bank and row
bit corner_watching = 1'b0;
longint corner_acts[longint unsigned][$];

function automatic longint unsigned corner_key(int unsigned pc, int unsigned bank,
                                               int unsigned row);
  return (longint'(pc) << 40) | (longint'(bank) << 20) | longint'(row);
endfunction

always @(posedge clk) begin
  if (corner_watching && rst_n) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_row_cmd[pc].op == ROW_ACT) begin
        longint unsigned key;
        key = corner_key(pc, phy_row_cmd[pc].bank, phy_row_cmd[pc].row);
        if (corner_acts.exists(key)) corner_acts[key].push_back(cycle);
      end
    end
  end
end

function automatic void corner_watch(int unsigned pc, int unsigned bank, int unsigned row);
  longint unsigned key;
  key = corner_key(pc, bank, row);
  if (!corner_acts.exists(key)) corner_acts[key] = {};
  corner_watching = 1'b1;
endfunction

function automatic int unsigned corner_act_count(int unsigned pc, int unsigned bank,
                                                 int unsigned row);
  longint unsigned key;
  key = corner_key(pc, bank, row);
  return corner_acts.exists(key) ? corner_acts[key].size() : 0;
endfunction

function automatic longint corner_first_act(int unsigned pc, int unsigned bank, int unsigned row,
                                            longint after);
  longint unsigned key;
  key = corner_key(pc, bank, row);
  if (corner_acts.exists(key)) begin
    foreach (corner_acts[key][i]) if (corner_acts[key][i] > after) return corner_acts[key][i];
  end
  return -1;
endfunction

// a row of a bank that no watched row uses yet
function automatic int unsigned corner_fresh_row(int unsigned pc, int unsigned bank);
  int unsigned row;
  do row = random_row(); while (corner_acts.exists(corner_key(pc, bank, row)));
  return row;
endfunction

// device cycle count, which injections are timed in
function automatic longint dev_cycle(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.cycle_now() : g_dev[1].u_dev.cycle_now();
endfunction

// ends of good frames seen by the reference receiver, in order and by row, and the frames whose
// row the device held open when they ended
longint corner_frame_ends[NUM_PC][$];
longint corner_frame_end[longint unsigned];
int unsigned corner_good_seen[NUM_PC];
int unsigned corner_open_frames = 0;

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) corner_good_seen[pc] = 0;
end

always @(negedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (sb_good[pc] != corner_good_seen[pc]) begin
      corner_good_seen[pc] = sb_good[pc];
      corner_frame_ends[pc].push_back(cycle);
      corner_frame_end[corner_key(pc, sb_frame[pc][31:27], sb_frame[pc][23:8])] = cycle;
      if (dev_open_row(
              pc, int'(sb_frame[pc][31:27]) % NUM_BANKS
          ) == int'(sb_frame[pc][23:8]) % (1 << ROW_BITS))
        corner_open_frames++;
    end
  end
end

// refreshes held past tRFC or tRFCpb by dev_busy_i, from the pins and the busy inputs; the
// reference timing is assumed, which only shifts the report in runs with another timing set
bit corner_ref_running[NUM_PC];
longint corner_ref_end[NUM_PC];
longint corner_busy_windows = 0;
longint corner_windows = 0;
longint corner_busy_window_cycles[$];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    corner_ref_running[pc] = 1'b0;
    corner_ref_end[pc] = 0;
  end
end

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (!rst_n) begin
      corner_ref_running[pc] = 1'b0;
    end else if (phy_row_cmd[pc].op inside {ROW_REF, ROW_REFPB}) begin
      longint done;
      done = cycle + longint'(phy_row_cmd[pc].op == ROW_REF ? TIMING_DEFAULT.trfc :
                              TIMING_DEFAULT.trfcpb);
      if (!corner_ref_running[pc] || done > corner_ref_end[pc]) corner_ref_end[pc] = done;
      corner_ref_running[pc] = 1'b1;
    end else if (corner_ref_running[pc] && cycle >= corner_ref_end[pc] && !dev_busy[pc]) begin
      corner_ref_running[pc] = 1'b0;
    end
  end
end

function automatic bit corner_held_by_busy(int unsigned pc);
  return corner_ref_running[pc] && cycle >= corner_ref_end[pc] && dev_busy[pc];
endfunction

function automatic bit corner_any_held();
  return corner_held_by_busy(0) || corner_held_by_busy(1);
endfunction

// every update window that opens while a refresh is held by busy is recorded with its lanes
logic corner_phy_ack_q = 1'b0;
logic corner_ctl_req_q = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    corner_phy_ack_q <= 1'b0;
    corner_ctl_req_q <= 1'b0;
  end else begin
    corner_phy_ack_q <= phy_upd_ack;
    corner_ctl_req_q <= ctl_upd_req;
    if ((phy_upd_ack && !corner_phy_ack_q) || (ctl_upd_req && !corner_ctl_req_q)) begin
      corner_windows++;
      if (corner_held_by_busy(0) || corner_held_by_busy(1)) begin
        corner_busy_windows++;
        corner_busy_window_cycles.push_back(cycle);
        $display("%s update window opened at cycle %0d with a refresh held by busy on%s%s",
                 phy_upd_ack && !corner_phy_ack_q ? "PHY" : "controller", cycle,
                 corner_held_by_busy(0) ? " pc0" : "", corner_held_by_busy(1) ? " pc1" : "");
      end
    end
  end
end

// DR-6 with weak rows: a weak-row ACT issued between a failing command cycle and its report is
// ignored by the device, so it must be replayed, and the entry must retire on the replayed ACT
task automatic test_dr6_weak();
  int unsigned pc;
  int unsigned attempts;
  int unsigned injected;
  int unsigned hits;
  int unsigned bank;
  int unsigned row;
  int unsigned lead;
  int unsigned injected_before;
  longint clears;
  longint lag[$];
  longint done;
  longint sent;
  longint unsigned key;
  longint failing;
  longint first;
  longint target;
  longint offset;
  logic [31:0] dlq;
  parity_counts_t baseline;
  bit traffic;
  bit hit;
  if (!$value$plusargs("ATTEMPTS=%d", attempts)) attempts = 24;
  force phy_init_done = 1'b0;
  pc = $urandom_range(NUM_PC - 1);
  replay_setup(PAR_LAT_MAX);
  ret_permille = 10;

  // every entry is urgent from its push, so its ACT follows the frame closely
  ret_setup_scaled(2, 2000);
  ret_change(RET_MSG, 1'b1);
  read_parity_counts(baseline);
  injected_before = dev_injected(pc);
  injected = 0;
  hits = 0;
  traffic = 1'b1;
  fork
    while (traffic) begin
      replay_traffic(10, 4, 50, 12);
      wait_cycles($urandom_range(80));
    end
    begin
      for (int n = 0; n < attempts; n++) begin
        bank = $urandom_range(NUM_BANKS - 1);
        row  = corner_fresh_row(pc, bank);
        corner_watch(pc, bank, row);

        // the first frames measure the lag from the frame's end to its ACT
        key  = corner_key(pc, bank, row);
        sent = cycle;
        dev_send_frame(pc, bank, row, 1'b0);
        while (!corner_frame_end.exists(key) && cycle - sent < 4000) @(posedge clk);
        if (!corner_frame_end.exists(key)) begin
          test_fail($sformatf("dr6_weak: no frame of bank %0d row %0d received", bank, row));
          break;
        end
        done = corner_frame_end[key];
        failing = -1;
        if (lag.size() >= 4) begin
          lag.sort();
          lead = 1;
          if (lag[lag.size()/2] > 2) begin
            lead = $urandom_range(
                lag[lag.size()/2] > PAR_LAT_MAX ? PAR_LAT_MAX - 1 : lag[lag.size()/2] - 2, 1);
          end
          target = done + lag[lag.size()/2] - longint'(lead);

          // the device counts its own cycles, and the target must stay ahead of both counts
          if (target >= cycle + 2) begin
            offset = dev_cycle(pc) - cycle;
            clears = par_clear_count[pc];
            dev_inject_at(pc, target + offset, "report");
            wait_injected(pc, injected_before + injected + 1, "report", hit);
            if (!hit) break;
            injected++;
            failing = dev_injected_cycle(pc) - offset;
            wait_recovered(pc, clears);
          end
        end
        wait_cycles(300);
        first = corner_first_act(pc, bank, row, sent);
        if (first < 0) begin
          test_fail($sformatf("dr6_weak: no ACT of bank %0d row %0d after its frame", bank, row));
          continue;
        end
        if (failing < 0) lag.push_back(first - done);
        if (failing >= 0 && first > failing && first <= failing + longint'(PAR_LAT_MAX)) begin
          hits++;
          $display(
              "dr6_weak: weak-row ACT of bank %0d row %0d at cycle %0d, %0d after the failing cycle, %0d ACTs",
              bank, row, first, first - failing, corner_act_count(pc, bank, row));
          if (corner_act_count(pc, bank, row) != 2) begin
            test_fail($sformatf(
                      "dr6_weak: bank %0d row %0d had %0d ACTs, the ignored one and its replay expected",
                      bank,
                      row,
                      corner_act_count(
                          pc, bank, row
                      )
                      ));
          end
        end
      end
      traffic = 1'b0;
    end
  join
  dev_inject_cancel(pc);
  wait_idle();
  wait_cycles(2 * ret_window);

  // frames keep arriving in message mode, so a fresh entry may be in use at any one read, but
  // an entry left behind keeps the count above zero for a whole window
  begin
    longint since;
    since = cycle;
    reg_read(REG_RET_DLQ0 + APB_ADDR_W'(4 * pc), dlq);
    while (dlq[6:0] != 0 && cycle - since < longint'(ret_window)) begin
      wait_cycles(20);
      reg_read(REG_RET_DLQ0 + APB_ADDR_W'(4 * pc), dlq);
    end
  end
  $display("dr6_weak: pc%0d, %0d errors, %0d weak-row ACTs inside the report latency, lag %p", pc,
           injected, hits, lag);
  if (dlq[6:0] != 0) begin
    test_fail($sformatf("dr6_weak: %0d deadline entries in use throughout a window", dlq[6:0]));
  end
  if (hits < 3) test_fail($sformatf("dr6_weak: only %0d ACTs inside the report latency", hits));
  read_back_pages();
  check_parity_counts("dr6_weak", baseline, pc, injected, injected, injected);
  ret_expect_clean(RET_MSG, "dr6_weak");
endtask

// DR-14: frames sent while the channel is in self-refresh. Outside message mode a frame is stray
// and the channel sleeps on. In message mode a good frame enters the deadline queue, which ends
// self-refresh, and its ACT follows the exit within the window. The receivers resynchronize at
// the exit, so the first good frame after it sets the expected sequence number.
task automatic sr_frames_enter(int unsigned sr_idle, output bit entered);
  power_setup(1'b0, 1'b1, 16, sr_idle);
  replay_traffic(20, 4, 50);
  wait_idle();
  wait_power_entry(1'b1, longint'(sr_idle) + 4 * longint'(TIMING_DEFAULT.trefi) + 4000, entered);
  wait_cycles(40);
  if (entered && !(dev_self_refresh(0) && dev_self_refresh(1))) begin
    test_fail("sr_frames: SRE on the pins but a device is not in self-refresh");
    entered = 1'b0;
  end
endtask

task automatic test_sr_frames();
  localparam int unsigned WINDOW = 4000;
  int unsigned pc;
  int unsigned sr_idle;
  int unsigned bank;
  int unsigned row;
  longint srx_before[NUM_PC];
  longint frames_before;
  longint frame_end;
  longint srx_at;
  longint act;
  longint done;
  longint start;
  ret_counts_t expected;
  bit entered;
  pc = $urandom_range(NUM_PC - 1);
  sr_idle = $urandom_range(300, 150);
  $display("sr_frames: frames to pc%0d, PWR_SR_IDLE %0d", pc, sr_idle);
  set_all_bank_refresh();
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);

  // mode none: the frame is stray, and nothing wakes the channel
  sr_frames_enter(sr_idle, entered);
  if (!entered) return;
  expect_power_state(2'd2, "sr_frames, mode none");
  for (int n = 0; n < NUM_PC; n++) srx_before[n] = srx_count[n];
  dev_send_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), 1'b1);
  sb_wait_quiet();
  wait_cycles(2000);
  for (int n = 0; n < NUM_PC; n++) begin
    if (srx_count[n] != srx_before[n] || !dev_self_refresh(n)) begin
      test_fail($sformatf("sr_frames: pc%0d left self-refresh for a frame in mode none", n));
    end
  end
  expected = no_counts();
  expected.stray = 1;
  ret_expect_counts(expected, "frame in self-refresh, mode none");
  ret_expect_status(1'b0, CAUSE_NONE, RET_NONE, "frame in self-refresh, mode none");
  reg_write(REG_PWR_CTRL, 32'h0);
  wait_cycles(200);
  reg_write(REG_RET_STATUS, 32'h8000_0000);

  // message mode, with short sweeps only to make the change short
  ret_scale = 1;
  ret_intervals = 16;
  ret_window = WINDOW;
  reg_write(REG_RET_SWEEP, ret_intervals);
  reg_write(REG_RET_WINDOW, WINDOW);
  reg_write(REG_RET_URGENT, WINDOW / 4);
  ret_change(RET_MSG);
  for (int n = 0; n < 2; n++) ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
  wait_cycles(200);
  ret_expect_clean(RET_MSG, "sr_frames, before self-refresh");

  sr_frames_enter(sr_idle, entered);
  if (!entered) return;
  expect_power_state(2'd2, "sr_frames, message mode");
  for (int n = 0; n < NUM_PC; n++) srx_before[n] = srx_count[n];
  bank = $urandom_range(NUM_BANKS - 1);
  row  = corner_fresh_row(pc, bank);
  corner_watch(pc, bank, row);
  frames_before = corner_frame_ends[pc].size();
  dev_send_frame(pc, bank, row, 1'b1);

  // the exit on both lanes, then keep the channel awake
  start = cycle;
  while ((srx_count[0] == srx_before[0] || srx_count[1] == srx_before[1]) && cycle - start < 4000)
    @(posedge clk);
  srx_at = cycle;
  reg_write(REG_PWR_CTRL, 32'h0);
  if (corner_frame_ends[pc].size() == frames_before) begin
    test_fail("sr_frames: the frame sent in self-refresh did not reach the receiver");
    return;
  end
  frame_end = corner_frame_ends[pc][frames_before];
  $display("sr_frames: frame in self-refresh ended at cycle %0d, SRX on both lanes by %0d",
           frame_end, srx_at);
  if (srx_count[0] == srx_before[0] || srx_count[1] == srx_before[1]) begin
    test_fail("sr_frames: a good frame in self-refresh, message mode, did not end self-refresh");
  end
  wait_cycles(WINDOW);
  act = corner_first_act(pc, bank, row, frame_end);
  $display("sr_frames: weak-row ACT at cycle %0d", act);
  if (act < 0 || act > frame_end + WINDOW) begin
    test_fail($sformatf("sr_frames: no ACT of bank %0d row %0d within the window", bank, row));
  end else if (act < srx_at) begin
    test_fail($sformatf("sr_frames: ACT at cycle %0d before the exit at %0d", act, srx_at));
  end
  ret_expect_clean(RET_MSG, "frame in self-refresh, message mode");

  // the first frame after the exit is lost, and the next good one sets the expected number
  dev_inject_drop(pc);
  ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
  for (int n = 0; n < 2; n++) ret_frame(pc, $urandom_range(NUM_BANKS - 1), random_row(), done);
  wait_cycles(200);
  ret_expect_counts(no_counts(), "first frame after the exit lost");
  ret_expect_status(1'b0, CAUSE_NONE, RET_MSG, "first frame after the exit lost");
  replay_traffic(60, 4, 50);
  read_back_pages();
endtask

// PHY and controller updates under busy-mode retention, at random times and as soon as a refresh
// is held by busy. A window may open while a refresh is held by busy, and then no refresh may be
// owed either. A bank interval can end between the drain and the acknowledgement, so one owed
// REFpb is accepted.
task automatic test_upd_busy();
  longint waited;
  longint window;
  longint seen;
  logic [31:0] stat;
  bit running;
  bit slverr;
  int unsigned checked;
  int unsigned count;
  if (!$value$plusargs("PERMILLE=%d", ret_permille)) ret_permille = 100;
  if (!$value$plusargs("COUNT=%d", count)) count = 1500;
  ret_init_method(RET_BUSY);
  ret_scale = 128;
  set_device_scale(ret_scale);
  ret_add_population(ret_permille);
  reg_write(REG_UPD_INTERVAL, 32'($urandom_range(6000, 3000)));
  u_axi.set_gaps(10, 10, 10, 20, 20);
  running = 1'b1;
  checked = 0;
  fork
    begin
      replay_traffic(count, 8, 50);
      wait_idle();
      running = 1'b0;
    end

    // half the requests are raised as soon as a refresh is held by busy
    while (running) begin
      if ($urandom_range(1) == 0) begin
        seen = cycle;
        while (running && !corner_any_held() && cycle - seen < 20000) @(posedge clk);
      end else begin
        wait_cycles($urandom_range(3000, 100));
      end
      if (!running) break;
      fork
        phy_update($urandom_range(300, 1), waited, window);
        begin
          @(posedge clk);
          while (!phy_upd_ack && phy_upd_req) @(posedge clk);
          if (phy_upd_ack && corner_any_held()) begin
            checked++;
            for (int pc = 0; pc < NUM_PC; pc++) begin
              u_apb.read(ref_stat(pc, 0), stat, slverr, pc == 0);
              if (stat[4:0] > 1) begin
                test_fail($sformatf(
                          "upd_busy: pc%0d owes %0d refreshes in a window opened at cycle %0d",
                          pc,
                          stat[4:0],
                          cycle
                          ));
              end
            end
          end
        end
      join
      if (window == 0) test_fail("upd_busy: PHY update not acknowledged");
    end
  join
  $display("upd_busy: %0d windows, %0d opened with a refresh held by busy, %0d of them checked",
           corner_windows, corner_busy_windows, checked);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(ref_stat(pc, 1), stat);
    $display("upd_busy: pc%0d %0d busy extensions, longest %0d cycles, %0d rows appended", pc,
             stat[15:0], stat[31:16], dev_rows_appended(pc));
  end
  if (corner_busy_windows == 0) begin
    test_fail("upd_busy: no window opened while a refresh was held by busy");
  end
  read_back_pages();
  if (dev_retention_violations() != 0) test_fail("upd_busy: weak rows lost");
endtask

// message mode with the frames of each lane in runs for one bank, at the steady rate of the
// population and with the window at its bound (Retention, Deadlines)
task automatic test_ret_bank_runs();
  int unsigned run;
  int unsigned total;
  int unsigned bank[NUM_PC];
  real rate;
  real spacing;
  int unsigned window;
  int unsigned urgent;
  int unsigned limit;
  int unsigned spread;
  int unsigned crowd;
  longint start;
  longint slack;
  longint worst;
  longint worst_pc[NUM_PC];
  longint ends[$];
  longint previous;
  longint gap_sum;
  longint gap_max;
  int unsigned gap_count;
  int unsigned late;
  int unsigned sent[NUM_PC];
  int unsigned rows[NUM_PC][$];
  int unsigned banks[NUM_PC][$];
  logic [31:0] dlq;
  ret_counts_t counts;
  ret_status_view_t view;
  if (!$value$plusargs("RUN=%d", run)) run = 64;
  if (!$value$plusargs("PERMILLE=%d", ret_permille)) ret_permille = 100;
  if (!$value$plusargs("FRAMES=%d", total)) total = 4 * run > 256 ? 4 * run : 256;
  rate = 3.0 * real'(ret_permille) / 1000.0 * real'(NUM_BANKS) * real'(1 << ROW_BITS) /
      real'(SWEEP_REFRESHES);
  window = int'($floor(64.0 * real'(TIMING_DEFAULT.trefi) / rate));
  if (!$value$plusargs("URGENT=%d", urgent)) urgent = window / 4;
  if (!$value$plusargs("SPREAD=%d", spread)) spread = 0;
  if (spread != 0 && run * NUM_BANKS < 2 * DLQ_DEPTH) begin
    test_fail($sformatf("bank_runs: too few banks to spread runs of %0d frames", run));
    return;
  end
  spacing = real'(TIMING_DEFAULT.trefi) / rate;
  if (spacing < real'(SB_NIBBLES)) spacing = real'(SB_NIBBLES);
  limit = (urgent >= window) ? 0 : urgent / int'(TIMING_DEFAULT.trc);
  if (limit > DLQ_DEPTH) limit = DLQ_DEPTH;
  $display("bank_runs: runs of %0d frames, %0d frames a lane, %0.1f frames per tREFI, window %0d",
           run, total, rate, window);
  $display("bank_runs: urgent below %0d cycles, at most %0d frames of one bank per window", urgent,
           limit);
  wait_init();
  if (NUM_BANKS == 32) set_all_bank_refresh();

  // short sweeps only to make the change short; no weak row is placed
  ret_scale = 1;
  ret_intervals = 16;
  ret_window = window;
  reg_write(REG_RET_SWEEP, ret_intervals);
  reg_write(REG_RET_WINDOW, window);
  reg_write(REG_RET_URGENT, urgent);
  ret_change(RET_MSG);
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  start = cycle;
  fork
    background_traffic(50, 6);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      automatic int unsigned lane = pc;
      fork
        begin
          bank[lane] = $urandom_range(NUM_BANKS - 1);
          for (int n = 0; n < total; n++) begin
            if (n % run == 0 && n != 0) begin
              int unsigned next;
              bit taken;
              do begin
                next  = $urandom_range(NUM_BANKS - 1);
                taken = (next == bank[lane]);

                // with SPREAD, a bank comes back only after a window's frames without it
                if (spread) begin
                  foreach (banks[lane][k]) begin
                    if (k + DLQ_DEPTH >= banks[lane].size() && banks[lane][k] == next) begin
                      taken = 1'b1;
                    end
                  end
                end
              end while (taken);
              bank[lane] = next;
            end
            while (real'(cycle - start) < real'(n) * spacing) @(posedge clk);
            banks[lane].push_back(bank[lane]);
            rows[lane].push_back(corner_fresh_row(lane, bank[lane]));
            corner_watch(lane, bank[lane], rows[lane][n]);
            dev_send_frame(lane, bank[lane], rows[lane][n], 1'b0);
          end
        end
      join_none
    end
  join_none
  while (real'(cycle - start) < real'(total) * spacing) @(posedge clk);
  sb_wait_quiet();
  wait_cycles(window + 1000);
  config_traffic_on = 1'b0;
  wait_idle();

  // slack of every entry at its first ACT, from the end of its frame
  worst = longint'(window);
  late  = 0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    worst_pc[pc] = longint'(window);
    ends = corner_frame_ends[pc];
    if (ends.size() < rows[pc].size()) begin
      test_fail($sformatf(
                "bank_runs: pc%0d %0d frames ended, %0d sent", pc, ends.size(), rows[pc].size()));
      continue;
    end
    ends = ends[ends.size()-rows[pc].size():$];
    gap_sum = 0;
    gap_count = 0;
    gap_max = 0;
    previous = -1;
    foreach (rows[pc][i]) begin
      longint act;
      act   = corner_first_act(pc, banks[pc][i], rows[pc][i], ends[i] - SB_NIBBLES);
      slack = (act < 0) ? -1 : ends[i] + longint'(window) - act;
      if (slack < 0) late++;
      if (slack < worst_pc[pc]) worst_pc[pc] = slack;

      // spacing of the ACTs of one run, in frame order
      if (i % run != 0 && act >= 0 && previous >= 0) begin
        gap_sum += act - previous;
        gap_count++;
        if (act - previous > gap_max) gap_max = act - previous;
      end
      previous = act;
    end
    if (worst_pc[pc] < worst) worst = worst_pc[pc];

    // most frames of one bank that ended within one window
    crowd = 0;
    foreach (ends[i]) begin
      int unsigned count;
      count = 0;
      for (int j = i; j < ends.size() && ends[j] - ends[i] < longint'(window); j++) begin
        if (banks[pc][j] == banks[pc][i]) count++;
      end
      if (count > crowd) crowd = count;
    end
    $display("bank_runs: pc%0d at most %0d frames of one bank within one window", pc, crowd);
    if (spread != 0 && crowd > run) begin
      test_fail($sformatf(
                "bank_runs: pc%0d sent %0d frames of one bank within one window", pc, crowd));
    end
    reg_read(REG_RET_DLQ0 + APB_ADDR_W'(4 * pc), dlq);
    $display("bank_runs: pc%0d least slack %0d cycles of %0d, deadline queue peak %0d", pc,
             worst_pc[pc], window, dlq[14:8]);
    if (gap_count != 0) begin
      $display("bank_runs: pc%0d ACTs of one bank %0.1f cycles apart on average, at most %0d", pc,
               real'(gap_sum) / real'(gap_count), gap_max);
    end
  end
  figure($sformatf("ret_bank_runs_%0d_least_slack", run), real'(worst), "cycles", ">= 0");
  ret_read_counts(counts);
  ret_read_status(view);
  $display("bank_runs: %s, fallback %0b", counts_text(counts), view.fallback);
  if (late != 0 || counts.missed != 0 || counts.overflow != 0 || view.fallback !== 1'b0) begin
    test_fail(
        $sformatf(
        "bank_runs: runs of %0d frames, %0d entries served late, %s", run, late, counts_text(counts)
        ));
  end
endtask

// a reset during an APB transfer and under AXI traffic, then an APB read, an AR and a write
// presented in the first cycle after it
task automatic test_reset_apb();
  logic [AXI_ADDR_W-1:0] addr;
  logic [31:0] data;
  longint release_cycle;
  longint aw_cycle;
  longint ar_cycle;
  bit slverr;
  bit aborted;
  longint stop;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  for (int round = 0; round < rounds; round++) begin
    wait_init();
    u_axi.set_gaps(10, 10, 10, 30, 30);
    fork
      random_traffic(400, 16, 4, 6, 50);
    join_none
    stop = cycle + longint'($urandom_range(2500, 300));
    while (cycle < stop) begin
      reg_write(REG_SCHED_AGE, 32'($urandom_range(4095, 1)));
      reg_write(REG_IRQ_ENABLE, 32'($urandom_range(511, 1)));
      reg_read(REG_SCHED_AGE, data);
    end
    disable fork;

    // the reset falls inside the access phase of a register write
    fork
      u_apb.transfer_until_reset(REG_SCHED_AGE, 1'b1, 32'h123, 4'hf, data, slverr, aborted);
      begin
        while (!(psel && penable)) @(negedge clk);
        #($urandom_range(1200, 100) * 1ps);
        rst_n = 1'b0;
      end
    join
    if (!aborted) test_fail("reset_apb: the register write completed before the reset");
    addr = random_line();
    u_axi.set_gaps(0, 0, 0, 0, 0);
    wait_cycles(2);
    u_axi.push_ar(make_cmd(16'h55, addr, 0, 6, AXI_BURST_INCR));
    addr = random_line();
    write_line(16'h66, addr);
    wait_cycles($urandom_range(10, 2));
    rst_n <= 1'b1;
    @(posedge clk);
    release_cycle = cycle;
    fork
      reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE in the first cycle after reset", 1'b0, 1'b1);
      begin
        aw_cycle = -1;
        ar_cycle = -1;
        while (aw_cycle < 0 || ar_cycle < 0) begin
          if (awvalid && awready && aw_cycle < 0) aw_cycle = cycle;
          if (arvalid && arready && ar_cycle < 0) ar_cycle = cycle;
          @(posedge clk);
        end
      end
    join
    reg_expect(REG_SCHED_AGE, 32'h0000_0200, "SCHED_AGE after reset");
    $display("reset_apb: AR accepted %0d and AW %0d cycles after the release",
             ar_cycle - release_cycle, aw_cycle - release_cycle);
    if (ar_cycle - release_cycle > 1 || aw_cycle - release_cycle > 1) begin
      test_fail($sformatf(
                "reset_apb: AR and AW presented in the first cycle after reset accepted %0d and %0d cycles later",
                ar_cycle - release_cycle,
                aw_cycle - release_cycle
                ));
    end
    wait_idle();
    read_line(16'h77, addr);
    u_axi.set_gaps(10, 10, 10, 30, 30);
    random_traffic(200, 16, 4, 6, 50);
    wait_idle();
  end
endtask

// checks added to the corner cases of the requirements

// a CRC error while busy stretches a REF: fallback at four times the rate with its interrupt, and
// the stretch counted as a busy extension of about 600 - tRFC cycles with no busy timeout
task automatic corner_expect_stretched_fallback(int unsigned pc);
  logic [31:0] data;
  ret_expect_rate(temp_shift() + 2, "CRC error in a stretched REF, in fallback");
  reg_read(REG_IRQ_STATUS, data);
  if (!data[RET_IRQ_BIT]) begin
    test_fail($sformatf("CRC error in a stretched REF: IRQ_STATUS %h without RET_FALLBACK", data));
  end
  reg_read(ref_stat(pc, 1), data);
  $display("CRC error in a stretched REF: pc%0d BUSY_EXT_COUNT %0d BUSY_EXT_MAX %0d", pc,
           data[15:0], data[31:16]);
  if (data[15:0] == 0 || data[31:16] < 600 - TIMING_DEFAULT.trfc - 16 ||
      data[31:16] > 600 - TIMING_DEFAULT.trfc + 16) begin
    test_fail($sformatf(
              "CRC error in a stretched REF: pc%0d BUSY_EXT_COUNT %0d BUSY_EXT_MAX %0d",
              pc,
              data[15:0],
              data[31:16]
              ));
  end
  reg_read(ref_stat(pc, 2), data);
  if (data[15:0] != 0) test_fail("CRC error in a stretched REF: busy timeout counted");
endtask

// the case is reached only if a frame ends while the device holds its row open
task automatic corner_expect_open_frames(string where);
  $display("%s: %0d frames ended with their row open", where, corner_open_frames);
  if (corner_open_frames == 0) test_fail($sformatf("%s: no frame ended with its row open", where));
endtask

// a rise to 4X keeps the owed refreshes and the limit (Refresh, Changes of limit, rate and mode)
task automatic corner_expect_rise_with_owed(int unsigned owed_before);
  logic [31:0] data;
  logic [31:0] ctrl;
  wait_cycles(2000);
  ret_expect_rate(2, "rise to 4X with refreshes owed");
  reg_read(REG_REF_CTRL, ctrl);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(ref_stat(pc, 0), data);
    $display("rise to 4X: pc%0d owes %0d, %0d before the rise", pc, data[4:0], owed_before);
    if (data[4:0] > ctrl[11:8]) begin
      test_fail($sformatf(
                "rise to 4X: pc%0d owes %0d refreshes, POSTPONE_MAX %0d", pc, data[4:0], ctrl[11:8]
                ));
    end
  end
endtask

// self-refresh entry with supplemental refreshes: every frame served by its deadline and no
// retention event, and the entry taken only with the receiver idle for three cycles
task automatic corner_expect_supplemental_clean(int unsigned pc, longint sre_at, longint burst_end);
  ret_counts_t counts;
  ret_status_view_t view;
  if (sre_at >= 0 && sre_at < burst_end + 3) begin
    test_fail($sformatf(
              "sr_supplemental: SRE at cycle %0d within three cycles of the last frame at %0d",
              sre_at,
              burst_end
              ));
  end
  ret_read_counts(counts);
  ret_read_status(view);
  $display("sr_supplemental: %s, fallback %0b", counts_text(counts), view.fallback);
  if (counts != no_counts() || view.fallback !== 1'b0) begin
    test_fail($sformatf("sr_supplemental: %s, fallback %0b", counts_text(counts), view.fallback));
  end
  if (dev_retention_violations() != 0) test_fail("sr_supplemental: retention violations");
endtask

// partial-strobe writes that the device ignored after a cycle, in its own count
function automatic int unsigned dev_ignored_partial_writes(int unsigned pc, longint first);
  int unsigned count;
  count = 0;
  if (pc == 0) begin
    foreach (g_dev[0].u_dev.ignored_log[i]) begin
      if (g_dev[0].u_dev.ignored_log[i].cycle > first &&
          g_dev[0].u_dev.ignored_log[i].col.op inside {COL_WR, COL_WRA} &&
          g_dev[0].u_dev.ignored_log[i].enables != '1)
        count++;
    end
  end else begin
    foreach (g_dev[1].u_dev.ignored_log[i]) begin
      if (g_dev[1].u_dev.ignored_log[i].cycle > first &&
          g_dev[1].u_dev.ignored_log[i].col.op inside {COL_WR, COL_WRA} &&
          g_dev[1].u_dev.ignored_log[i].enables != '1)
        count++;
    end
  end
  return count;
endfunction

// a parity error on an ACT with at least two ACTs before it in its tFAW window, while partial
// writes are in flight behind it; the writes the device ignored are replayed with their data
task automatic test_faw_partial_act();
  int unsigned pc;
  int unsigned errors;
  int unsigned in_window;
  int unsigned partial;
  int unsigned hits;
  int unsigned injected_before;
  longint act_cycles[$];
  longint failed_at;
  longint offset;
  parity_counts_t baseline;
  bit hit;
  bit done;
  force phy_init_done = 1'b0;
  pc = $urandom_range(NUM_PC - 1);
  replay_setup($urandom_range(PAR_LAT_MAX, 4));
  read_parity_counts(baseline);
  errors = 0;
  hits   = 0;
  done   = 1'b0;
  fork
    // partial writes to new rows in many banks, so ACTs crowd the tFAW window
    while (!done) begin
      for (int i = 0; i < 8; i++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = line_addr(pc, $urandom_range(NUM_BANKS - 1), random_row(),
                         $urandom_range(DATA_SLOTS - 1));
        replay_lines.push_back(addr);
        u_axi.write_random(make_cmd(random_id(16), addr, 0, 6, AXI_BURST_INCR), 1'b1);
      end
      throttle(16);
    end
    forever begin
      @(posedge clk);
      if (phy_row_cmd[pc].op inside {ROW_ACT, ROW_REFPB}) act_cycles.push_back(cycle);
      if (act_cycles.size() > 8) void'(act_cycles.pop_front());
    end
    begin
      for (int attempt = 0; attempt < 40 && hits < 3; attempt++) begin
        dev_inject_on(pc, "ACT", $urandom_range(4, 1));
        wait_injected(pc, injected_before + errors + 1, "ACT", hit);
        if (!hit) break;
        errors++;
        offset = dev_cycle(pc) - cycle;
        failed_at = dev_injected_cycle(pc);
        in_window = 0;
        foreach (act_cycles[i]) begin
          if (act_cycles[i] + offset < failed_at - 1 &&
              act_cycles[i] + offset > failed_at - longint'(TIMING_DEFAULT.tfaw))
            in_window++;
        end
        wait_recovered(pc, baseline.clears[pc] + errors - 1);
        partial = dev_ignored_partial_writes(pc, failed_at);
        $display(
            "faw_partial_act: ACT failed at device cycle %0d, %0d ACTs before it in the tFAW window, %0d partial writes ignored",
            failed_at, in_window, partial);
        if (in_window >= 2 && partial != 0) hits++;
      end
      if (hits == 0) begin
        test_fail(
            "faw_partial_act: no failing ACT with two ACTs in its tFAW window and a partial write behind it");
      end
      done = 1'b1;
    end
  join_any
  disable fork;
  read_back_pages();
  check_parity_counts("faw_partial_act", baseline, pc, errors, errors, errors);
endtask

task automatic run_corner_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "dr6_weak": fork begin test_random_start(); test_dr6_weak(); end join
    "sr_frames": fork begin test_random_start(); test_sr_frames(); end join
    "upd_busy": fork begin test_random_start(); test_upd_busy(); end join
    "ret_bank_runs": fork begin test_random_start(); test_ret_bank_runs(); end join
    "reset_apb": fork begin test_random_start(); test_reset_apb(); end join
    "faw_partial_act": fork begin test_random_start(); test_faw_partial_act(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
