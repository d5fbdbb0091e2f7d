// device cycle counter of one lane
function automatic longint dev_now(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.cycle_now() : g_dev[1].u_dev.cycle_now();
endfunction

// a second error placed in one step of the recovery from a first error on a write
typedef enum int {
  SECOND_HOLD,
  SECOND_PREA,
  SECOND_REOPEN,
  SECOND_REPLAY
} second_step_e;

localparam int SECOND_STEPS = 4;

task automatic test_replay_states();
  int unsigned lat;
  int unsigned rounds;
  int unsigned reached[SECOND_STEPS];
  string step_names[SECOND_STEPS];
  step_names = '{"hold", "PREA", "reopening ACT", "replay"};
  reached = '{default: 0};
  force phy_init_done = 1'b0;
  if (!$value$plusargs("PAR_LAT=%d", lat)) lat = $urandom_range(3, 1);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  $display("replay_states: %0d rounds, PAR_LAT %0d", rounds, lat);

  // rows stay open, so the recovery has rows to reopen
  set_open_page();
  replay_setup(lat);
  replay_traffic(200, 4, 70);
  wait_idle();

  for (int round = 0; round < int'(rounds); round++) begin
    second_step_e step;
    int unsigned pc;
    int unsigned first_count;
    int unsigned errors;
    int unsigned replays;
    int open_rows[MAX_BANKS];
    int unsigned opened;
    int unsigned nth;
    int unsigned expected_bank;
    int unsigned seen;
    longint clears;
    longint reports;
    longint first_cycle;
    parity_counts_t baseline;
    bit hit;
    bit done;
    row_cmd_t row;
    col_cmd_t col;
    step = second_step_e'(round % SECOND_STEPS);
    pc   = $urandom_range(NUM_PC - 1);
    read_parity_counts(baseline);
    reports = par_report_count[pc];
    first_count = dev_injected(pc);
    errors = 2;
    replays = 2;
    dev_inject_on(pc, "WR", $urandom_range(6, 2));
    done = 1'b0;
    fork
      while (!done) begin
        replay_traffic(40, 4, 80, 32);
        wait_cycles($urandom_range(100));
      end
      begin
        wait_injected(pc, first_count + 1, "first WR", hit);
        opened = 0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          open_rows[bank] = dev_open_row(pc, bank);
          if (open_rows[bank] >= 0) opened++;
        end
        clears = par_clear_count[pc];
        first_cycle = dev_injected_cycle(pc);
        if (hit) begin
          case (step)
            // the next ignored cycle fails too, so its report comes while the lane drains, and
            // it starts nothing
            SECOND_HOLD: begin
              dev_inject_at(pc, dev_now(pc), "report");
              errors  = 2;
              replays = 1;
              do @(negedge clk); while (!phy_par_clear[pc]);
              if (par_report_count[pc] - reports >= 2) reached[step]++;
              wait_injected(pc, first_count + 2, "ignored cycle", hit);
            end
            SECOND_PREA: begin
              dev_inject_on(pc, "PREA", 1, 1'b1);
              wait_injected(pc, first_count + 2, "recovery PREA", hit);
              row = dev_injected_row(pc);
              if (hit && row.op != ROW_PREA) begin
                test_fail($sformatf(
                          "the second error hit %s, not the recovery's PREA", row.op.name()));
              end else if (hit) begin
                reached[step]++;
              end
            end
            SECOND_REOPEN: begin
              // the reopening ACTs come in ascending bank order, one per open row
              nth = (opened > 1) ? $urandom_range(opened - 1, 1) : 1;
              expected_bank = 0;
              seen = 0;
              for (int bank = 0; bank < NUM_BANKS; bank++) begin
                if (open_rows[bank] >= 0) begin
                  seen++;
                  if (seen == int'(nth)) expected_bank = bank;
                end
              end
              dev_inject_on(pc, "ACT", nth, 1'b1);
              wait_injected(pc, first_count + 2, "reopening ACT", hit);
              row = dev_injected_row(pc);
              if (hit && opened != 0) begin
                if (row.bank != expected_bank || int'(row.row) != open_rows[row.bank]) begin
                  test_fail($sformatf(
                            "reopening ACT %0d is bank %0d row %0d, expected bank %0d row %0d",
                            nth,
                            row.bank,
                            row.row,
                            expected_bank,
                            open_rows[expected_bank]
                            ));
                end else begin
                  reached[step]++;
                end
              end
            end
            SECOND_REPLAY: begin
              dev_inject_on(pc, "WR", 1, 1'b1);
              wait_injected(pc, first_count + 2, "replayed WR", hit);
              col = dev_injected_col(pc);
              if (hit && !dev_replayed_write(pc)) begin
                test_fail($sformatf(
                          "the first WR after the clear, bank %0d column %0d, is not a replayed write",
                          col.bank,
                          col.col
                          ));
              end else if (hit) begin
                reached[step]++;
              end
            end
            default: ;
          endcase
          $display(
              "replay_states: round %0d pc%0d, first error at %0d with %0d rows open, second %s at %0d",
              round, pc, first_cycle, opened, step_names[step], dev_injected_cycle(pc));
          wait_recovered(pc, step == SECOND_HOLD ? clears : par_clear_count[pc]);
        end
        done = 1'b1;
      end
    join
    wait_idle();
    wait_cycles(50);
    if (!hit) errors = 1;
    check_parity_counts($sformatf("replay_states round %0d (%s)", round, step_names[step]),
                        baseline, pc, errors, hit ? replays : 1, hit ? replays : 1);
  end
  read_back_pages();

  // every step must have been reached at least once
  for (int s = 0; s < SECOND_STEPS; s++) begin
    $display("replay_states: second error during %s reached in %0d rounds", step_names[s],
             reached[s]);
    if (int'(rounds) >= SECOND_STEPS && reached[s] == 0)
      test_fail($sformatf("no second error landed during %s", step_names[s]));
  end
endtask

// forced onto the read return of the PHY port
logic [NUM_PC-1:0] stray_valid;
logic [NUM_PC-1:0][BURST_W-1:0] stray_burst;

// read bursts from the PHY with no read outstanding are dropped and counted per lane; by default
// they come before the first read after reset, with +AFTER_READ also between later reads
task automatic test_stray_data();
  int unsigned sent[NUM_PC];
  bit after_read;
  parity_counts_t baseline;
  parity_counts_t after;
  sent = '{default: 0};
  after_read = $test$plusargs("AFTER_READ");
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  read_parity_counts(baseline);

  for (int round = 0; round < 8; round++) begin
    int unsigned pc;
    pc = (round + $urandom_range(1)) % NUM_PC;

    // quiet lanes: no command on either for twice the read latency, no burst due
    do begin
      @(negedge clk);
    end while (cycle - last_command[0] <= 2 * longint'(TIMING_DEFAULT.rl) ||
               cycle - last_command[1] <= 2 * longint'(TIMING_DEFAULT.rl) ||
               g_dev[0].u_dev.reads_in_flight() || g_dev[1].u_dev.reads_in_flight());
    stray_burst = {NUM_PC * BURST_W / 32{$urandom()}};
    stray_valid = NUM_PC'(1 << pc);
    force phy_rdata = stray_burst;
    force phy_rvalid = stray_valid;
    @(negedge clk);
    release phy_rvalid;
    release phy_rdata;
    sent[pc]++;
    wait_cycles($urandom_range(30));

    // writes read check bursts too, so traffic comes between the strays only with +AFTER_READ
    if (after_read && round % 2 == 1) begin
      replay_traffic(30, 4, 50);
      wait_idle();
    end
  end
  wait_cycles(20);
  read_parity_counts(after);
  replay_traffic(100, 4, 50);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("stray_data: pc%0d %0d stray bursts sent, STATS_PAR_ERR strays +%0d errors +%0d", pc,
             sent[pc], 16'(after.strays[pc] - baseline.strays[pc]),
             16'(after.errors[pc] - baseline.errors[pc]));
    if (16'(after.strays[pc] - baseline.strays[pc]) != 16'(sent[pc])) begin
      test_fail($sformatf(
                "pc%0d: STATS_PAR_ERR bits 31:16 went up by %0d for %0d stray bursts",
                pc,
                16'(after.strays[pc] - baseline.strays[pc]),
                sent[pc]
                ));
    end
    if (after.errors[pc] != baseline.errors[pc]) begin
      test_fail($sformatf("pc%0d: parity errors counted for stray bursts", pc));
    end
  end
  if (sent[0] == 0 || sent[1] == 0) test_fail("a lane got no stray burst");
  read_back_pages();
endtask

// Reads forwarded from queued writes at a short read latency, with errors on any cycle at the
// longest report latency, so that forwarded data can be returned before the error that freezes
// its cycle is reported; the replay must not send it again.
task automatic test_replay_forward();
  cfg_timing_t timing;
  int unsigned rate;
  int unsigned count;
  int unsigned rl;
  parity_counts_t baseline;
  parity_counts_t after;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("RATE=%d", rate)) rate = 2000;
  if (!$value$plusargs("COUNT=%d", count)) count = 600;
  if (!$value$plusargs("RL=%d", rl)) rl = 2;
  $display("replay_forward: RL %0d, PAR_LAT %0d, %0d errors per million cycles", rl, PAR_LAT_MAX,
           rate);
  replay_setup(PAR_LAT_MAX);
  timing = TIMING_DEFAULT;
  timing.rl = 8'(rl);
  program_timing(timing);
  commit_timing(timing, "read latency");
  u_axi.set_gaps(0, 0, 0, 0, 0);
  read_parity_counts(baseline);
  g_dev[0].u_dev.inject_random(rate, 1'b1);
  g_dev[1].u_dev.inject_random(rate, 1'b1);

  // each line is read right behind its full-line write, so the read is forwarded
  for (int n = 0; n < int'(count); n++) begin
    logic [AXI_ADDR_W-1:0] addr;
    addr = random_line();
    replay_lines.push_back(addr);
    write_line(random_id(16), addr);
    read_line(random_id(16), addr);
    throttle(16);
  end
  wait_idle();
  dev_inject_cancel(0);
  dev_inject_cancel(1);
  wait_cycles(200);
  read_back_pages();
  read_parity_counts(after);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    int unsigned reported;
    int unsigned replays;
    reported = after.reports[pc] - baseline.reports[pc];
    replays  = 16'(after.replays[pc] - baseline.replays[pc]);
    $display("replay_forward: pc%0d %0d errors, STATS_PAR_ERR +%0d, PAR_REPLAY +%0d, %0d clears",
             pc, reported, 16'(after.errors[pc] - baseline.errors[pc]), replays,
             after.clears[pc] - baseline.clears[pc]);
    if (reported == 0) test_fail($sformatf("replay_forward: no error injected on pc%0d", pc));
    if (16'(after.errors[pc] - baseline.errors[pc]) != 16'(reported)) begin
      test_fail($sformatf(
                "replay_forward: STATS_PAR_ERR of pc%0d counts %0d of %0d errors",
                pc,
                16'(after.errors[pc] - baseline.errors[pc]),
                reported
                ));
    end
    if (replays == 0 || replays > reported ||
        longint'(replays) > after.clears[pc] - baseline.clears[pc]) begin
      test_fail($sformatf(
                "replay_forward: PAR_REPLAY of pc%0d went up by %0d for %0d errors and %0d clears",
                pc,
                replays,
                reported,
                after.clears[pc] - baseline.clears[pc]
                ));
    end
    if (after.strays[pc] != baseline.strays[pc]) begin
      test_fail($sformatf(
                "replay_forward: %0d stray read bursts on pc%0d",
                16'(after.strays[pc] - baseline.strays[pc]),
                pc
                ));
    end
    if (dev_ignoring(pc)) test_fail($sformatf("replay_forward: pc%0d device still ignores", pc));
  end
endtask

task automatic run_coverage_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "replay_states": fork begin test_random_start(); test_replay_states(); end join
    "stray_data": fork begin test_random_start(); test_stray_data(); end join
    "replay_forward": fork begin test_random_start(); test_replay_forward(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
