// the two REFs of the reset initialization sequence are not the engine's
localparam int unsigned RP_INIT_REFS = 2;

// The engine takes a reach when it chooses a refresh, a few cycles ahead of the pins, and the
// count of bank intervals between two refreshes can be one more than their distance gives.
localparam longint RP_ISSUE_JITTER = 8;

localparam longint RP_TREFI = longint'(TIMING_DEFAULT.trefi);
localparam int unsigned RP_REPORTS = 5;

bit rp_watch = 1'b0;
bit rp_window = 1'b0;
int unsigned rp_rate = 1;
int unsigned rp_postpone = 8;
int unsigned rp_pullin = 8;
int unsigned rp_unit = NUM_BANKS;
int unsigned rp_seen[NUM_PC];
longint rp_time[NUM_PC][$];
longint rp_paid_before[NUM_PC][$];
longint rp_paid[NUM_PC];
int unsigned rp_late[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    rp_seen[pc] = 0;
    rp_paid[pc] = 0;
    rp_late[pc] = 0;
  end
end

function automatic int unsigned rp_rate_of(logic [1:0] code);
  return (code == 2'd0) ? 1 : (code == 2'd1) ? 2 : 4;
endfunction

// per-bank refresh needs an interval long enough to force a REFpb in it
function automatic bit rp_per_bank_used(bit per_bank, int unsigned postpone, int unsigned rate);
  return per_bank && RP_TREFI >= longint'((postpone <= 1 ? 24 : 16) * NUM_BANKS * rate);
endfunction

// latest cycle at which the refresh with index may be issued, against the one with index first
function automatic longint rp_limit_cycle(int unsigned pc, int unsigned first, int unsigned index);
  longint limit;
  longint paid;
  limit = longint'(rp_postpone > 1 ? rp_postpone : 1) * NUM_BANKS;
  paid  = (index < rp_paid_before[pc].size() ? rp_paid_before[pc][index] : rp_paid[pc]) -
      rp_paid_before[pc][first];
  return rp_time[pc][first] + ((limit + paid + 1) * RP_TREFI + NUM_BANKS * rp_rate - 1) /
      (NUM_BANKS * rp_rate) + RP_ISSUE_JITTER;
endfunction

// a refresh issued at now, or still missing at now, against the reaches of every earlier one
function automatic void rp_check_window(int unsigned pc, longint now, int unsigned index,
                                        bit pending);
  longint worst;
  longint limit;
  int worst_first;
  string what;
  worst = 0;
  worst_first = -1;
  for (int unsigned first = 0; first < index; first++) begin
    if (now - rp_limit_cycle(pc, first, index) > worst) begin
      worst = now - rp_limit_cycle(pc, first, index);
      worst_first = first;
    end
  end
  if (worst_first < 0) return;
  rp_late[pc]++;
  if (rp_late[pc] > RP_REPORTS) return;
  limit = rp_limit_cycle(pc, worst_first, index);
  what  = pending ? $sformatf("no REF by cycle %0d,", now) : $sformatf("REF at cycle %0d", now);
  test_fail($sformatf(
            "pc%0d: %s %0d cycles past the window limit of cycle %0d, set by the REF of cycle %0d (POSTPONE_MAX %0d, %0dX)",
            pc,
            what,
            worst,
            limit,
            rp_time[pc][worst_first],
            rp_postpone,
            rp_rate
            ));
endfunction

always @(posedge clk) begin
  if (rst_n && rp_watch) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_row_cmd[pc].op inside {ROW_REF, ROW_REFPB}) begin
        rp_seen[pc]++;
        if (rp_seen[pc] > RP_INIT_REFS) begin
          if (rp_window) rp_check_window(pc, cycle, rp_time[pc].size(), 1'b0);
          rp_time[pc].push_back(cycle);
          rp_paid_before[pc].push_back(rp_paid[pc]);
          rp_paid[pc] += (phy_row_cmd[pc].op == ROW_REF) ? NUM_BANKS : 1;
        end
      end
    end
  end
end

// bank intervals paid for on the pins between two cycles
function automatic longint rp_paid_between(int unsigned pc, longint from, longint to);
  longint paid;
  paid = 0;
  foreach (rp_time[pc][i]) begin
    if (rp_time[pc][i] < from || rp_time[pc][i] >= to) continue;
    paid += ((i + 1 < rp_time[pc].size() ? rp_paid_before[pc][i+1] : rp_paid[pc]) -
             rp_paid_before[pc][i]);
  end
  return paid;
endfunction

// The balance stays between the pull-in and postponement limits, so the refreshes of a span pay
// for its bank intervals within both limits, a refresh in flight at each end and one interval
// that may be owed beyond the limit while a refresh runs.
task automatic rp_check_pace(string name, longint from, longint to);
  longint intervals;
  longint slack;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    intervals = (to - from) * NUM_BANKS * rp_rate / RP_TREFI;
    slack = longint'(rp_postpone + rp_pullin + 3) * rp_unit;
    $display("%s: pc%0d %0d bank intervals from cycle %0d to %0d, %0d paid, %0d PDE, %0d PDX", name,
             pc, intervals, from, to, rp_paid_between(pc, from, to), pde_count[pc], pdx_count[pc]);
    if (rp_paid_between(pc, from, to) + slack < intervals) begin
      test_fail($sformatf(
                "%s: pc%0d refreshes paid for %0d of %0d bank intervals from cycle %0d to %0d",
                name,
                pc,
                rp_paid_between(
                    pc, from, to
                ),
                intervals,
                from,
                to
                ));
    end
  end
endtask

// every lane entered power-down after the enable
task automatic rp_expect_power_down(string name, longint enabled);
  int unsigned refreshes;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    refreshes = 0;
    foreach (rp_time[pc][i]) if (rp_time[pc][i] > enabled) refreshes++;
    if (last_pde[pc] <= enabled) begin
      test_fail($sformatf(
                "%s: no PDE on pc%0d in %0d idle cycles after PD_ENABLE at %0dX, %0d refreshes in that time",
                name,
                pc,
                cycle - enabled,
                rp_rate,
                refreshes
                ));
    end
  end
endtask

// refresh limits, temperature and retention scale, set while the PHY is untrained
task automatic rp_setup(bit per_bank, int unsigned postpone, int unsigned pullin, logic [1:0] code,
                        int unsigned scale, bit temp_stable);
  logic [31:0] ref_ctrl;
  rp_postpone = postpone;
  rp_pullin = pullin;
  rp_rate = rp_rate_of(code);
  rp_unit = rp_per_bank_used(per_bank, postpone, rp_rate) ? 1 : NUM_BANKS;
  set_device_scale(scale);
  set_device_postpone(postpone);
  if (temp_stable) reg_write(REG_REF_LIMIT, {16'd400, 16'd20});
  temp_rate = code;
  set_device_rate(code);
  ref_ctrl = {12'd0, 4'(pullin), 4'd0, 4'(postpone), 7'd0, per_bank};
  reg_write(REG_REF_CTRL, ref_ctrl);
  reg_expect(REG_REF_CTRL, ref_ctrl, "REF_CTRL");
  $display("refresh_power: REF_CTRL %h, %0dX, retention and sweep divided by %0d", ref_ctrl,
           rp_rate, scale);

  // the new rate is in use before the engine starts
  wait_cycles(100);
  rp_watch = 1'b1;
endtask

// an idle all-bank channel that has pulled refreshes in, with power-down enabled
task automatic test_refresh_pd_window();
  int unsigned scale;
  int unsigned postpone;
  int unsigned code;
  longint cycles;
  longint enabled;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("SCALE=%d", scale)) scale = 512;
  if (!$value$plusargs("POSTPONE=%d", postpone)) postpone = 1;
  if (!$value$plusargs("CODE=%d", code)) code = 0;
  rp_setup(1'b0, postpone, 8, 2'(code), scale, code != 0);
  if (!$value$plusargs("CYCLES=%d", cycles)) begin
    cycles = 2 * longint'(8192 / scale) * RP_TREFI / rp_rate + 2000;
  end
  rp_window = 1'b1;
  release phy_init_done;
  wait_init();
  wait_cycles(2800);

  enabled = cycle;
  reg_write(REG_PWR_PD_IDLE, 32'd64);
  reg_write(REG_PWR_CTRL, 32'h1);
  $display("refresh_pd_window: PD_ENABLE at cycle %0d, idle for %0d cycles", enabled, cycles);
  wait_cycles(cycles);

  for (int pc = 0; pc < NUM_PC; pc++) rp_check_window(pc, cycle, rp_time[pc].size(), 1'b1);
  rp_window = 1'b0;
  rp_expect_power_down("refresh_pd_window", enabled);
  rp_check_pace("refresh_pd_window", enabled, cycle);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("refresh_pd_window: pc%0d %0d REFs, %0d past the window limit", pc,
             rp_time[pc].size(), rp_late[pc]);
  end
endtask

// an idle channel at the reset refresh settings, at the rate of CODE
task automatic test_refresh_pd_idle();
  int unsigned scale;
  int unsigned code;
  longint cycles;
  longint enabled;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("SCALE=%d", scale)) scale = 512;
  if (!$value$plusargs("CODE=%d", code)) code = 1;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 8000;
  rp_setup(1'b1, 8, 8, 2'(code), scale, 1'b1);
  release phy_init_done;
  wait_init();
  wait_cycles(1800);

  enabled = cycle;
  reg_write(REG_PWR_CTRL, 32'h1);
  $display("refresh_pd_idle: PD_ENABLE at cycle %0d, idle for %0d cycles", enabled, cycles);
  wait_cycles(cycles);

  rp_expect_power_down("refresh_pd_idle", enabled);
  rp_check_pace("refresh_pd_idle", enabled, cycle);
endtask

// random traffic at 4X per-bank refresh with parity errors on the command cycles
task automatic test_refresh_replay();
  int unsigned scale;
  int unsigned postpone;
  int unsigned code;
  int unsigned per_million;
  int unsigned lat;
  int unsigned count;
  parity_counts_t baseline;
  parity_counts_t after;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("SCALE=%d", scale)) scale = 256;
  if (!$value$plusargs("POSTPONE=%d", postpone)) postpone = 8;
  if (!$value$plusargs("CODE=%d", code)) code = 2;
  if (!$value$plusargs("RATE=%d", per_million)) per_million = 2000;
  if (!$value$plusargs("PAR_LAT=%d", lat)) lat = $urandom_range(PAR_LAT_MAX, 1);
  if (!$value$plusargs("COUNT=%d", count)) count = 400;
  $display("refresh_replay: %0d errors per million command cycles, PAR_LAT %0d", per_million, lat);
  rp_setup(1'b1, postpone, 8, 2'(code), scale, 1'b1);
  replay_setup(lat);
  u_axi.set_gaps(10, 10, 10, 20, 20);
  read_parity_counts(baseline);
  dev_inject_random(0, per_million);
  dev_inject_random(1, per_million);
  replay_traffic(count, 8, 50);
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
    $display(
        "refresh_replay: pc%0d %0d errors, STATS_PAR_ERR +%0d, PAR_REPLAY +%0d, %0d clears, %0d refreshes, longest report to clear %0d cycles",
        pc, reported, 16'(after.errors[pc] - baseline.errors[pc]), replays,
        after.clears[pc] - baseline.clears[pc], rp_time[pc].size(), par_recovery_max[pc]);
    if (reported == 0) test_fail($sformatf("refresh_replay: no error injected on pc%0d", pc));
    if (16'(after.errors[pc] - baseline.errors[pc]) != 16'(reported)) begin
      test_fail($sformatf(
                "refresh_replay: STATS_PAR_ERR of pc%0d counts %0d of %0d errors",
                pc,
                16'(after.errors[pc] - baseline.errors[pc]),
                reported
                ));
    end
    if (replays == 0 || replays > reported) begin
      test_fail(
          $sformatf(
          "refresh_replay: PAR_REPLAY of pc%0d went up by %0d for %0d errors", pc, replays, reported
          ));
    end
    if (dev_ignoring(pc))
      test_fail($sformatf("refresh_replay: pc%0d device still ignores commands", pc));
  end
endtask

task automatic run_refresh_power_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "refresh_pd_window": fork begin test_random_start(); test_refresh_pd_window(); end join
    "refresh_pd_idle": fork begin test_random_start(); test_refresh_pd_idle(); end join
    "refresh_replay": fork begin test_random_start(); test_refresh_replay(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
