localparam logic [APB_ADDR_W-1:0] REG_PAR_CTRL = 12'h140;
localparam logic [APB_ADDR_W-1:0] REG_PAR_REPLAY = 12'h148;
localparam logic [APB_ADDR_W-1:0] REG_STATS_PAR_ERR = 12'h16c;
localparam logic [APB_ADDR_W-1:0] REG_STATS_STRIDE = 12'h010;
localparam longint INJECT_TIMEOUT = 60000;

typedef struct {
  int unsigned replays[NUM_PC];
  int unsigned errors[NUM_PC];
  int unsigned strays[NUM_PC];
  longint      clears[NUM_PC];
  int unsigned reports[NUM_PC];
} parity_counts_t;

logic [AXI_ADDR_W-1:0] replay_pages[$];
logic [AXI_ADDR_W-1:0] replay_lines[$];

// per-lane device access
task automatic dev_inject_on(int unsigned pc, string kind, int unsigned count = 1,
                             bit after_clear = 1'b0, string how = "");
  if (pc == 0) g_dev[0].u_dev.inject_on(kind, count, after_clear, how);
  else g_dev[1].u_dev.inject_on(kind, count, after_clear, how);
endtask

task automatic dev_inject_at(int unsigned pc, longint when, string how = "row");
  if (pc == 0) g_dev[0].u_dev.inject_at(when, how);
  else g_dev[1].u_dev.inject_at(when, how);
endtask

task automatic dev_inject_random(int unsigned pc, int unsigned per_million);
  if (pc == 0) g_dev[0].u_dev.inject_random(per_million);
  else g_dev[1].u_dev.inject_random(per_million);
endtask

task automatic dev_inject_cancel(int unsigned pc);
  if (pc == 0) g_dev[0].u_dev.inject_cancel();
  else g_dev[1].u_dev.inject_cancel();
endtask

function automatic int unsigned dev_injected(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.injected_parity_errors() :
      g_dev[1].u_dev.injected_parity_errors();
endfunction

function automatic int unsigned dev_reports(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.parity_reports() : g_dev[1].u_dev.parity_reports();
endfunction

function automatic int unsigned dev_ignored_writes(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.ignored_write_count() : g_dev[1].u_dev.ignored_write_count();
endfunction

function automatic bit dev_ignoring(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.ignoring_commands() : g_dev[1].u_dev.ignoring_commands();
endfunction

function automatic longint dev_injected_cycle(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.last_injected_cycle() : g_dev[1].u_dev.last_injected_cycle();
endfunction

function automatic row_cmd_t dev_injected_row(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.last_injected_row() : g_dev[1].u_dev.last_injected_row();
endfunction

function automatic col_cmd_t dev_injected_col(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.last_injected_col() : g_dev[1].u_dev.last_injected_col();
endfunction

function automatic int dev_open_row(int unsigned pc, int unsigned bank);
  return (pc == 0) ? g_dev[0].u_dev.open_row_of(bank) : g_dev[1].u_dev.open_row_of(bank);
endfunction

// the last injected write matches one that the device ignored before it
function automatic bit dev_replayed_write(int unsigned pc);
  if (pc == 0) begin
    return g_dev[0].u_dev.was_ignored_write(
        g_dev[0].u_dev.last_injected_col(),
        g_dev[0].u_dev.last_injected_data(),
        g_dev[0].u_dev.last_injected_enables(),
        g_dev[0].u_dev.last_injected_cycle()
    );
  end
  return g_dev[1].u_dev.was_ignored_write(
      g_dev[1].u_dev.last_injected_col(),
      g_dev[1].u_dev.last_injected_data(),
      g_dev[1].u_dev.last_injected_enables(),
      g_dev[1].u_dev.last_injected_cycle()
  );
endfunction

// parity report latency in the register and both device models
task automatic set_par_lat(int unsigned lat);
  reg_write(REG_PAR_CTRL, 32'(lat));
  g_dev[0].u_dev.set_par_lat(lat);
  g_dev[1].u_dev.set_par_lat(lat);
  tb_par_lat = lat;
endtask

task automatic read_parity_counts(output parity_counts_t counts);
  logic [31:0] data;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(REG_PAR_REPLAY + APB_ADDR_W'(4 * pc), data);
    counts.replays[pc] = data[15:0];
    reg_read(REG_STATS_PAR_ERR + APB_ADDR_W'(pc) * REG_STATS_STRIDE, data);
    counts.errors[pc]  = data[15:0];
    counts.strays[pc]  = data[31:16];
    counts.clears[pc]  = par_clear_count[pc];
    counts.reports[pc] = dev_reports(pc);
  end
endtask

// replays counted between replay_min and replay_max, errors exactly
task automatic check_parity_counts(string name, parity_counts_t baseline, int unsigned pc,
                                   int unsigned errors, int unsigned replay_min,
                                   int unsigned replay_max);
  parity_counts_t after;
  read_parity_counts(after);
  for (int lane = 0; lane < NUM_PC; lane++) begin
    int unsigned want_errors;
    int unsigned replays;
    want_errors = (lane == pc) ? errors : 0;
    replays = 16'(after.replays[lane] - baseline.replays[lane]);
    $display(
        "%s: pc%0d %0d errors reported, STATS_PAR_ERR +%0d, PAR_REPLAY +%0d, %0d clears, %0d stray bursts, longest report to clear %0d cycles",
        name, lane, after.reports[lane] - baseline.reports[lane],
        16'(after.errors[lane] - baseline.errors[lane]), replays,
        after.clears[lane] - baseline.clears[lane], after.strays[lane] - baseline.strays[lane],
        par_recovery_max[lane]);
    if (after.reports[lane] - baseline.reports[lane] != want_errors) begin
      test_fail($sformatf(
                "%s: device reported %0d parity errors on pc%0d, expected %0d",
                name,
                after.reports[lane] - baseline.reports[lane],
                lane,
                want_errors
                ));
    end
    if (16'(after.errors[lane] - baseline.errors[lane]) != 16'(want_errors)) begin
      test_fail($sformatf(
                "%s: STATS_PAR_ERR of pc%0d went up by %0d, expected %0d",
                name,
                lane,
                16'(after.errors[lane] - baseline.errors[lane]),
                want_errors
                ));
    end
    if (lane == pc ? (replays < replay_min || replays > replay_max) : replays != 0) begin
      test_fail($sformatf(
                "%s: PAR_REPLAY of pc%0d went up by %0d, expected %0d to %0d",
                name,
                lane,
                replays,
                lane == pc ? replay_min : 0,
                lane == pc ? replay_max : 0
                ));
    end
    if (after.strays[lane] != baseline.strays[lane]) begin
      test_fail($sformatf(
                "%s: %0d stray read bursts on pc%0d",
                name,
                16'(after.strays[lane] - baseline.strays[lane]),
                lane
                ));
    end
    if (lane == pc && errors != 0 && after.clears[lane] == baseline.clears[lane]) begin
      test_fail($sformatf("%s: no parity clear on pc%0d", name, lane));
    end
    if (dev_ignoring(lane))
      test_fail($sformatf("%s: pc%0d device still ignores commands", name, lane));
  end
endtask

task automatic check_parity_irq(string name, int unsigned pc);
  logic [31:0] status;
  reg_read(REG_IRQ_STATUS, status);
  if (!status[pc])
    test_fail($sformatf("%s: IRQ_STATUS %h without PAR_ERR_PC%0d", name, status, pc));
  @(negedge clk);
  if (irq !== 1'b1)
    test_fail($sformatf("%s: irq_o low with PAR_ERR_PC%0d set and enabled", name, pc));
  reg_write(REG_IRQ_STATUS, 32'h0000_0003);
endtask

// random bursts on recorded pages, so every line they touch can be read back at the end
task automatic replay_traffic(int unsigned count, int unsigned max_lines, int unsigned write_pct,
                              int unsigned depth = 24);
  logic [AXI_ADDR_W-1:0] page;
  if (replay_pages.size() == 0) for (int i = 0; i < 4; i++) replay_pages.push_back(random_page());
  for (int n = 0; n < count; n++) begin
    throttle(depth);
    if ($urandom_range(7) == 0) begin
      page = random_page();
      replay_pages.push_back(page);
    end else begin
      page = replay_pages[$urandom_range(replay_pages.size()-1)];
    end
    issue_random(random_id(16), page, max_lines, write_pct);
  end
endtask

task automatic read_back_pages();
  wait_idle();
  foreach (replay_pages[i])
    u_axi.push_ar(make_cmd(random_id(8), replay_pages[i], 63, 6, AXI_BURST_INCR));
  foreach (replay_lines[i]) read_line(random_id(8), replay_lines[i]);
  wait_idle();
endtask

task automatic wait_injected(int unsigned pc, int unsigned count, string what, output bit hit);
  longint start;
  start = cycle;
  while (dev_injected(pc) < count && cycle - start < INJECT_TIMEOUT) @(posedge clk);
  hit = dev_injected(pc) >= count;
  if (!hit)
    test_fail($sformatf("%s: no matching command on pc%0d in %0d cycles", what, pc, INJECT_TIMEOUT
              ));
endtask

// the recovery ends with the clear, and the lane stays listening for a while
task automatic wait_recovered(int unsigned pc, longint clears);
  longint start;
  start = cycle;
  while (par_clear_count[pc] <= clears && cycle - start < 20000) @(posedge clk);
  wait_cycles(200);
endtask

// the latency is changed while the PHY is untrained, so no report is due across the change;
// the caller forces phy_init_done low first
task automatic replay_setup(int unsigned lat);
  set_par_lat(lat);
  reg_write(REG_IRQ_ENABLE, 32'h0000_0003);
  release phy_init_done;
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
endtask

// one error on the count-th command of a kind, under traffic
task automatic test_replay_kind();
  string kind;
  int unsigned pc;
  int unsigned count;
  int unsigned lat;
  int unsigned max_count;
  parity_counts_t baseline;
  bit hit;
  bit done;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("KIND=%s", kind)) kind = "ACT";
  if (!$value$plusargs("PAR_LAT=%d", lat)) lat = $urandom_range(PAR_LAT_MAX, 1);
  if (!$value$plusargs("MAX_COUNT=%d", max_count)) max_count = 12;
  pc = $urandom_range(NUM_PC - 1);
  count = $urandom_range(max_count, 1);
  $display("replay: error on %s number %0d of pc%0d, PAR_LAT %0d", kind, count, pc, lat);
  if (kind == "REF") set_all_bank_refresh();
  if (kind == "PRE") reg_write(REG_SCHED_PAGE, 32'h0100_0008);
  if (kind == "WR_PARTIAL") count = $urandom_range(4, 1);
  replay_setup(lat);
  read_parity_counts(baseline);
  dev_inject_on(pc, kind, count);
  done = 1'b0;
  fork
    while (!done) begin
      replay_traffic(40, 6, kind inside {"WR", "WRA", "WR_PARTIAL"} ? 80 : 50);
      wait_cycles($urandom_range(300));
    end
    begin
      wait_injected(pc, 1, kind, hit);
      if (hit) begin
        $display("replay: %s on pc%0d failed at cycle %0d", kind, pc, dev_injected_cycle(pc));
        wait_recovered(pc, baseline.clears[pc]);
      end
      done = 1'b1;
    end
  join
  read_back_pages();
  check_parity_counts("replay", baseline, pc, 32'(hit), 32'(hit), 32'(hit));
  if (hit) check_parity_irq("replay", pc);
endtask

// an error during initialization, on its PREA or one of its MRS steps
task automatic test_replay_init();
  string kind;
  int unsigned pc;
  logic [7:0] expected[MODE_REGISTERS];
  init_step_t steps[6];
  parity_counts_t baseline;
  bit hit;
  int unsigned count;
  if (!$value$plusargs("KIND=%s", kind)) kind = "MRS";
  if (!$value$plusargs("COUNT=%d", count)) count = 300;
  pc = $urandom_range(NUM_PC - 1);
  force phy_init_done = 1'b0;
  foreach (expected[i]) expected[i] = 8'h00;
  steps[0] = '{op: INIT_PREA, mr: 4'd0, value: 8'd0, wait_cycles: 16'd0};
  steps[1] = '{op: INIT_MRS, mr: 4'd3, value: 8'($urandom()), wait_cycles: 16'd0};
  steps[2] = '{op: INIT_MRS, mr: 4'd7, value: 8'($urandom()), wait_cycles: 16'd2};
  steps[3] = '{op: INIT_REF, mr: 4'd0, value: 8'd0, wait_cycles: 16'd0};
  steps[4] = '{op: INIT_MRS, mr: 4'd9, value: 8'($urandom()), wait_cycles: 16'd0};
  steps[5] = '{op: INIT_WAIT, mr: 4'd0, value: 8'd0, wait_cycles: 16'd16};
  foreach (steps[i]) begin
    if (steps[i].op == INIT_MRS) expected[steps[i].mr] = steps[i].value;
    reg_write(REG_INIT_STEP0 + APB_ADDR_W'(4 * i), 32'(steps[i]));
  end
  reg_write(REG_INIT_CTRL, 32'd6);
  set_par_lat($urandom_range(PAR_LAT_MAX, 1));
  reg_write(REG_IRQ_ENABLE, 32'h0000_0003);
  read_parity_counts(baseline);
  dev_inject_on(pc, kind, kind == "MRS" ? $urandom_range(3, 1) : 1);
  $display("replay: error on an initialization %s of pc%0d", kind, pc);
  release phy_init_done;
  wait_injected(pc, 1, kind, hit);
  wait_init();
  wait_cycles(500);
  for (int lane = 0; lane < NUM_PC; lane++) begin
    for (int i = 0; i < MODE_REGISTERS; i++) begin
      if (device_mode_register(lane, i) !== expected[i]) begin
        test_fail($sformatf(
                  "pc%0d MR%0d holds %h after initialization, expected %h",
                  lane,
                  i,
                  device_mode_register(
                      lane, i
                  ),
                  expected[i]
                  ));
      end
    end
  end
  u_axi.set_gaps(10, 10, 10, 10, 10);
  replay_traffic(count, 6, 50);
  read_back_pages();
  check_parity_counts("replay_init", baseline, pc, 32'(hit), 32'(hit), 32'(hit));
endtask

// a second error on the recovery's PREA, a recovery ACT or a replayed WR
task automatic test_replay_second();
  string second;
  int unsigned pc;
  int unsigned lat;
  int open_rows[MAX_BANKS];
  int unsigned opened;
  parity_counts_t baseline;
  bit hit;
  bit done;
  row_cmd_t row;
  col_cmd_t col;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("SECOND=%s", second)) second = "ACT";
  if (!$value$plusargs("PAR_LAT=%d", lat)) lat = $urandom_range(PAR_LAT_MAX, 4);
  pc = $urandom_range(NUM_PC - 1);
  $display("replay: second error on the %s of the recovery of pc%0d, PAR_LAT %0d", second, pc, lat);

  // rows stay open, so the recovery has rows to reopen and writes meet open rows
  set_open_page();
  replay_setup(lat);
  replay_traffic(200, 4, 70);
  wait_idle();
  read_parity_counts(baseline);
  dev_inject_on(pc, "WR", $urandom_range(6, 2));
  done = 1'b0;
  fork
    while (!done) begin
      replay_traffic(40, 4, 80, 32);
      wait_cycles($urandom_range(100));
    end
    begin
      wait_injected(pc, 1, "first WR", hit);
      opened = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        open_rows[bank] = dev_open_row(pc, bank);
        if (open_rows[bank] >= 0) opened++;
      end
      $display("replay: first error at cycle %0d with %0d rows open, %0d writes ignored so far",
               dev_injected_cycle(pc), opened, dev_ignored_writes(pc));
      if (hit && opened == 0 && second == "ACT") begin
        test_fail("no row open at the first error, so the recovery has no row to reopen");
      end
      if (hit) begin
        dev_inject_on(pc, second, 1, 1'b1);
        wait_injected(pc, 2, {"recovery ", second}, hit);
      end
      if (hit) begin
        row = dev_injected_row(pc);
        col = dev_injected_col(pc);
        $display("replay: second error at cycle %0d on %s", dev_injected_cycle(pc),
                 second == "WR" ? col.op.name() : row.op.name());
        case (second)
          "ACT": begin
            if (open_rows[row.bank] != int'(row.row)) begin
              test_fail($sformatf(
                        "the first ACT after the clear, bank %0d row %0d, reopens no row that was open at the error",
                        row.bank,
                        row.row
                        ));
            end
          end
          "WR": begin
            if (!dev_replayed_write(pc)) begin
              test_fail($sformatf(
                        "the first WR after the clear, bank %0d column %0d, is not a replayed write",
                        col.bank,
                        col.col
                        ));
            end
          end
          default: ;
        endcase
        wait_recovered(pc, par_clear_count[pc]);
      end
      done = 1'b1;
    end
  join
  read_back_pages();
  check_parity_counts("replay_second", baseline, pc, hit ? 2 : 1, 1, 2);
endtask

// errors inside the report latency, followed by writes that the device ignores (DR-6)
task automatic test_replay_latency_write();
  int unsigned pc;
  int unsigned ignored;
  longint first;
  parity_counts_t baseline;
  bit hit;
  bit done;
  force phy_init_done = 1'b0;
  pc = $urandom_range(NUM_PC - 1);
  replay_setup(PAR_LAT_MAX);
  replay_traffic(100, 4, 60);
  wait_idle();
  read_parity_counts(baseline);
  dev_inject_on(pc, "WR", $urandom_range(8, 2));
  done = 1'b0;
  fork
    while (!done) begin
      replay_traffic(30, 8, 90, 32);
      wait_cycles($urandom_range(20));
    end
    begin
      wait_injected(pc, 1, "WR", hit);
      if (hit) begin
        first = dev_injected_cycle(pc);
        dev_inject_at(pc, first + $urandom_range(PAR_LAT_MAX - 1, 1), "col");
        wait_injected(pc, 2, "second error inside the latency", hit);
        wait_recovered(pc, baseline.clears[pc]);
      end
      done = 1'b1;
    end
  join
  read_back_pages();
  ignored = (pc == 0) ? g_dev[0].u_dev.ignored_writes_after(first) :
      g_dev[1].u_dev.ignored_writes_after(first);
  $display("replay_dr6: %0d writes after the first error ignored by pc%0d", ignored, pc);
  if (hit && ignored == 0) begin
    test_fail(
        "no write followed the errors inside the report latency, so the case was not reached");
  end
  check_parity_counts("replay_dr6", baseline, pc, hit ? 2 : 1, 1, 2);
endtask

// an error inside a tFAW window while a partial write is in flight
task automatic test_replay_faw_partial();
  int unsigned pc;
  longint act_cycles[$];
  longint failed_at;
  int unsigned in_window;
  int unsigned target;
  parity_counts_t baseline;
  bit hit;
  bit done;
  force phy_init_done = 1'b0;
  pc = $urandom_range(NUM_PC - 1);
  replay_setup($urandom_range(PAR_LAT_MAX, 2));
  read_parity_counts(baseline);
  hit  = 1'b0;
  done = 1'b0;
  fork
    // partial writes to new rows in many banks, so ACTs crowd the tFAW window
    while (!done) begin
      for (int i = 0; i < 8; i++) begin
        axi_cmd_t cmd;
        logic [AXI_ADDR_W-1:0] addr;
        addr = line_addr(
            pc,
            $urandom_range(
                NUM_BANKS - 1
            ),
            $urandom_range(
                (1 << ROW_BITS) - 1
            ),
            $urandom_range(
                DATA_SLOTS - 1)
        );
        replay_lines.push_back(addr);
        cmd = make_cmd(random_id(16), addr, 0, 6, AXI_BURST_INCR);
        u_axi.write_random(cmd, 1'b1);
      end
      throttle(16);
    end
    forever begin
      @(posedge clk);
      if (phy_row_cmd[pc].op inside {ROW_ACT, ROW_REFPB}) act_cycles.push_back(cycle);
      if (act_cycles.size() > 8) void'(act_cycles.pop_front());
    end
    begin
      for (int attempt = 0; attempt < 50 && !hit; attempt++) begin
        target = dev_injected(pc) + 1;
        dev_inject_on(pc, "WR_PARTIAL", $urandom_range(3, 1));
        wait_injected(pc, target, "partial WR", hit);
        if (!hit) break;
        failed_at = dev_injected_cycle(pc);
        in_window = 0;
        foreach (act_cycles[i]) begin
          if (act_cycles[i] > failed_at - longint'(TIMING_DEFAULT.tfaw)) in_window++;
        end
        $display("replay_faw: partial write failed at cycle %0d with %0d ACTs in the tFAW window",
                 failed_at, in_window);
        wait_recovered(pc, baseline.clears[pc]);
        if (in_window < 2) begin
          hit = 1'b0;
          read_parity_counts(baseline);
        end
      end
      if (!hit) test_fail("no partial write failed inside a tFAW window with two ACTs in it");
      done = 1'b1;
    end
  join_any
  disable fork;
  read_back_pages();
  check_parity_counts("replay_faw", baseline, pc, 32'(hit), 32'(hit), 32'(hit));
endtask

// random errors on both lanes under random traffic
task automatic test_replay_random();
  int unsigned rate;
  int unsigned lat;
  int unsigned count;
  parity_counts_t baseline;
  parity_counts_t after;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("RATE=%d", rate)) rate = 1000;
  if (!$value$plusargs("PAR_LAT=%d", lat)) lat = $urandom_range(PAR_LAT_MAX, 1);
  if (!$value$plusargs("COUNT=%d", count)) count = 1500;
  $display("replay_random: %0d errors per million command cycles, PAR_LAT %0d", rate, lat);
  replay_setup(lat);
  u_axi.set_gaps(10, 10, 10, 20, 20);
  read_parity_counts(baseline);
  dev_inject_random(0, rate);
  dev_inject_random(1, rate);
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
        "replay_random: pc%0d %0d errors, STATS_PAR_ERR +%0d, PAR_REPLAY +%0d, %0d clears, longest report to clear %0d cycles",
        pc, reported, 16'(after.errors[pc] - baseline.errors[pc]), replays,
        after.clears[pc] - baseline.clears[pc], par_recovery_max[pc]);
    if (reported == 0) test_fail($sformatf("replay_random: no error injected on pc%0d", pc));
    if (16'(after.errors[pc] - baseline.errors[pc]) != 16'(reported)) begin
      test_fail($sformatf(
                "replay_random: STATS_PAR_ERR of pc%0d counts %0d of %0d errors",
                pc,
                16'(after.errors[pc] - baseline.errors[pc]),
                reported
                ));
    end
    if (replays == 0 || replays > reported || longint'(replays) > after.clears[pc] - baseline.clears[pc]) begin
      test_fail($sformatf(
                "replay_random: PAR_REPLAY of pc%0d went up by %0d for %0d errors and %0d clears",
                pc,
                replays,
                reported,
                after.clears[pc] - baseline.clears[pc]
                ));
    end
    if (after.strays[pc] != baseline.strays[pc]) begin
      test_fail($sformatf(
                "replay_random: %0d stray read bursts on pc%0d",
                16'(after.strays[pc] - baseline.strays[pc]),
                pc
                ));
    end
    if (dev_ignoring(pc)) test_fail($sformatf("replay_random: pc%0d device still ignores", pc));
  end
endtask

// isolated errors, each counted once in PAR_REPLAY and STATS_PAR_ERR, with its interrupt
task automatic test_replay_counts();
  parity_counts_t baseline;
  int unsigned rounds;
  bit hit;
  bit done;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
  replay_setup(4);
  for (int round = 0; round < rounds; round++) begin
    int unsigned pc;
    pc = round % NUM_PC;
    read_parity_counts(baseline);
    dev_inject_on(pc, "ANY", $urandom_range(20, 1));
    done = 1'b0;
    fork
      while (!done) begin
        replay_traffic(20, 4, 50);
        wait_cycles($urandom_range(200));
      end
      begin
        wait_injected(pc, round / NUM_PC + 1, "any command", hit);
        if (hit) wait_recovered(pc, baseline.clears[pc]);
        done = 1'b1;
      end
    join
    wait_idle();
    wait_cycles(50);
    check_parity_counts($sformatf("replay_counts round %0d", round), baseline, pc, 32'(hit),
                        32'(hit), 32'(hit));
    if (hit) check_parity_irq("replay_counts", pc);
  end
  read_back_pages();
endtask

// reset between an error and the end of its recovery, then an access in the first cycle after it
task automatic test_replay_reset();
  int unsigned pc;
  int unsigned target;
  longint reports;
  longint clears;
  bit hit;
  int unsigned rounds;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  replay_setup($urandom_range(PAR_LAT_MAX, 1));
  for (int round = 0; round < int'(rounds); round++) begin
    pc = $urandom_range(NUM_PC - 1);
    reports = par_report_count[pc];
    target = dev_injected(pc) + 1;
    dev_inject_on(pc, "ANY", $urandom_range(30, 5));
    fork
      begin
        u_axi.set_gaps(10, 10, 10, 30, 30);
        random_traffic(2000, 16, 4, 6, 50);
      end
      begin
        // the reset follows the report, so no report of a cycle before it arrives after it;
        // even rounds reset before the clear, odd rounds during the recovery after it
        wait_injected(pc, target, "any command", hit);
        if (hit) begin
          while (par_report_count[pc] == reports) @(posedge clk);
          if (round % 2 == 0) begin
            wait_cycles($urandom_range(2));
          end else begin
            clears = par_clear_count[pc];
            while (par_clear_count[pc] == clears) @(posedge clk);
            wait_cycles($urandom_range(12));
          end
        end
      end
    join_any
    disable fork;
    $display("replay_reset: reset at cycle %0d, %0d cycles after the error on pc%0d, device %s",
             cycle, cycle - dev_injected_cycle(pc), pc, dev_ignoring(pc
             ) ? "ignoring" : "listening");
    dev_inject_cancel(0);
    dev_inject_cancel(1);
    force phy_init_done = 1'b0;
    reset_and_first_access($urandom_range(10, 2));
    replay_setup($urandom_range(PAR_LAT_MAX, 1));
    u_axi.set_gaps(10, 10, 10, 30, 30);
    random_traffic(200, 16, 4, 4, 50);
    wait_idle();
    for (int lane = 0; lane < NUM_PC; lane++) begin
      if (dev_ignoring(lane))
        test_fail($sformatf("replay_reset: pc%0d device ignores after reset", lane));
    end
  end
endtask

task automatic run_replay_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "replay_kind": fork begin test_random_start(); test_replay_kind(); end join
    "replay_init": fork begin test_random_start(); test_replay_init(); end join
    "replay_second": fork begin test_random_start(); test_replay_second(); end join
    "replay_latency_write": fork begin test_random_start(); test_replay_latency_write(); end join
    "replay_faw_partial": fork begin test_random_start(); test_replay_faw_partial(); end join
    "replay_random": fork begin test_random_start(); test_replay_random(); end join
    "replay_counts": fork begin test_random_start(); test_replay_counts(); end join
    "replay_reset": fork begin test_random_start(); test_replay_reset(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
