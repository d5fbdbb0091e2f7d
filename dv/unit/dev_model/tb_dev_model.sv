module tb_dev_model;
  timeunit 1ns; timeprecision 1ps;
  import bhm_pkg::*;

  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned ROW_BITS = 14;
  localparam int unsigned PC = 1;
  localparam int unsigned RL = TIMING_DEFAULT.rl;
  localparam int unsigned PAR_LAT = 4;
  localparam logic [BURST_W-1:0] CLOSED_READ = {(BURST_W / 32) {32'hdead_beef}};

  logic                       clk;
  row_cmd_t                   row_cmd;
  col_cmd_t                   col_cmd;
  logic     [    BURST_W-1:0] wdata;
  logic     [BURST_BYTES-1:0] wben;
  logic     [    BURST_W-1:0] rdata;
  logic                       rvalid;
  logic                       par_err;
  logic                       par_clear;
  logic                       busy;
  logic     [            3:0] sb_data;
  logic                       sb_strobe;

  bhm_dev_model #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS),
      .PC       (PC)
  ) u_dev (
      .clk_i      (clk),
      .row_cmd_i  (row_cmd),
      .col_cmd_i  (col_cmd),
      .wdata_i    (wdata),
      .wben_i     (wben),
      .rdata_o    (rdata),
      .rvalid_o   (rvalid),
      .par_err_o  (par_err),
      .par_clear_i(par_clear),
      .busy_o     (busy),
      .sb_data_o  (sb_data),
      .sb_strobe_o(sb_strobe)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // cycle of the edge that samples a command
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // monitors
  logic        [BURST_W-1:0] reads_seen   [longint];
  longint                    par_seen     [$];
  longint                    busy_seen    [$];
  int unsigned               failures = 0;

  always @(posedge clk) begin
    if (rvalid) reads_seen[cycle] = rdata;
    if (par_err) par_seen.push_back(cycle);
    if (busy) busy_seen.push_back(cycle);
    if (sb_strobe || sb_data != '0) begin
      $error("sideband driven at cycle %0d", cycle);
      failures++;
    end
  end

  // record builders
  function automatic row_cmd_t row(row_op_e op, int unsigned bank = 0, int unsigned row_addr = 0);
    row_cmd_t cmd;
    cmd.op   = op;
    cmd.bank = MAX_BANK_W'(bank);
    cmd.row  = MAX_ROW_W'(row_addr);
    cmd.par  = 1'b0;
    cmd.par  = row_parity(cmd);
    return cmd;
  endfunction

  function automatic col_cmd_t col(col_op_e op, int unsigned bank = 0, int unsigned column = 0);
    col_cmd_t cmd;
    cmd.op   = op;
    cmd.bank = MAX_BANK_W'(bank);
    cmd.col  = COL_W'(column);
    cmd.par  = 1'b0;
    cmd.par  = col_parity(cmd);
    return cmd;
  endfunction

  // written independently of the model from the documented fill rule
  function automatic logic [BURST_W-1:0] fill(int unsigned bank, int unsigned row_addr,
                                              int unsigned column);
    logic [BURST_W-1:0] pattern;
    for (int unsigned word = 0; word < 8; word++) begin
      pattern[word*32+:32] = {1'b1, 1'(PC), 5'(bank), 16'(row_addr), 6'(column), 3'(word)};
    end
    return pattern;
  endfunction

  function automatic logic [BURST_W-1:0] random_burst();
    logic [BURST_W-1:0] data;
    for (int i = 0; i < BURST_W / 32; i++) data[i*32+:32] = $urandom();
    return data;
  endfunction

  // drivers, one command cycle per step
  longint last;

  // the testbench acts just after each edge, so model state read here is settled
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic step(row_cmd_t row_rec = row(ROW_NOP), col_cmd_t col_rec = col(COL_NOP),
                      logic [BURST_W-1:0] data = '0, logic [BURST_BYTES-1:0] enables = '0);
    row_cmd <= row_rec;
    col_cmd <= col_rec;
    wdata   <= data;
    wben    <= enables;
    @(posedge clk);
    last = cycle;
    #0.1;
    row_cmd <= row(ROW_NOP);
    col_cmd <= col(COL_NOP);
    wdata   <= '0;
    wben    <= '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // issue a command exactly gap cycles after the previous one
  task automatic after(int unsigned gap, row_cmd_t row_rec = row(ROW_NOP),
                       col_cmd_t col_rec = col(COL_NOP), logic [BURST_W-1:0] data = '0,
                       logic [BURST_BYTES-1:0] enables = '0);
    if (gap == 0) $fatal(1, "gap of zero");
    idle(gap - 1);
    step(row_rec, col_rec, data, enables);
  endtask

  task automatic pulse_clear();
    par_clear <= 1'b1;
    tick();
    par_clear <= 1'b0;
  endtask

  // checks
  int unsigned seen = 0;

  task automatic expect_count(string name, int unsigned count);
    int unsigned got;
    got = u_dev.violations() - seen;
    if (got != count) begin
      $error("%s: model flagged %0d violations, expected %0d", name, got, count);
      failures++;
    end else begin
      $display("ok   %s (%0d flagged)", name, got);
    end
    seen = u_dev.violations();
  endtask

  task automatic expect_read(string name, longint at, logic [BURST_W-1:0] data);
    while (cycle <= at) tick();
    if (!reads_seen.exists(at)) begin
      $error("%s: no read burst at cycle %0d", name, at);
      failures++;
    end else if (reads_seen[at] !== data) begin
      $error("%s: read burst at cycle %0d is %h, expected %h", name, at, reads_seen[at], data);
      failures++;
    end
  endtask

  task automatic expect_no_read(string name, longint from, longint to);
    while (cycle <= to) tick();
    for (longint at = from; at <= to; at++) begin
      if (reads_seen.exists(at)) begin
        $error("%s: unexpected read burst at cycle %0d", name, at);
        failures++;
      end
    end
  endtask

  task automatic check(string name, bit condition);
    if (!condition) begin
      $error("%s failed", name);
      failures++;
    end
  endtask

  // bring every bank to closed with all timing met
  task automatic settle();
    idle(100);
    step(row(ROW_PREA));
    idle(100);
  endtask

  task automatic legal_data_path();
    logic   [BURST_W-1:0] first;
    logic   [BURST_W-1:0] second;
    logic   [BURST_W-1:0] merged;
    longint               reads  [3];
    first = random_burst();
    second = random_burst();
    merged = fill(0, 5, 4);
    merged[63:0] = second[63:0];

    step(row(ROW_ACT, 0, 5));
    after(12, row(ROW_NOP), col(COL_WR, 0, 3), first, '1);
    after(1, row(ROW_NOP), col(COL_WR, 0, 4), second, 32'h0000_00ff);
    after(8, row(ROW_NOP), col(COL_RD, 0, 3));
    reads[0] = last;
    after(1, row(ROW_NOP), col(COL_RD, 0, 4));
    reads[1] = last;
    after(1, row(ROW_NOP), col(COL_RD, 0, 5));
    reads[2] = last;
    after(3, row(ROW_PRE, 0));
    after(8, row(ROW_ACT, 0, 6));
    expect_read("write then read", reads[0] + RL, first);
    expect_read("partial write merge", reads[1] + RL, merged);
    expect_read("unwritten burst", reads[2] + RL, fill(0, 5, 5));
    expect_no_read("read latency", reads[0] + 1, reads[0] + RL - 1);
    check("peek of written burst", u_dev.peek_burst(0, 5, 3) == first);
    check("peek of other row", u_dev.peek_burst(0, 6, 3) == fill(0, 6, 3));
    expect_count("row hit writes and reads", 0);
    settle();

    // backdoor
    u_dev.poke_burst(7, 100, 9, first);
    step(row(ROW_ACT, 7, 100));
    after(12, row(ROW_NOP), col(COL_RD, 7, 9));
    expect_read("poke then read", last + RL, first);
    expect_count("backdoor poke", 0);
    settle();
  endtask

  task automatic legal_activates();
    step(row(ROW_ACT, 1, 1));
    after(4, row(ROW_ACT, 2, 1));
    after(4, row(ROW_ACT, 5, 1));
    after(4, row(ROW_ACT, 9, 1));
    after(8, row(ROW_ACT, 13, 1));
    expect_count("four ACTs in tFAW, fifth at tFAW", 0);
    settle();

    // auto-precharge closes at ACT + tRAS for a read, WR + WL + 1 + tWR for a write
    step(row(ROW_ACT, 3, 7));
    after(12, row(ROW_NOP), col(COL_RDA, 3, 0));
    after(13, row(ROW_ACT, 3, 8));
    after(12, row(ROW_NOP), col(COL_WRA, 3, 1), random_burst(), '1);
    after(20, row(ROW_ACT, 3, 9));
    expect_count("RDA and WRA then ACT at tRP", 0);
    settle();
  endtask

  task automatic legal_refresh();
    int unsigned busy_before;
    step(row(ROW_REF));
    after(72, row(ROW_ACT, 0, 1));
    expect_count("REF then ACT at tRFC", 0);
    settle();

    step(row(ROW_REFPB, 2));
    after(4, row(ROW_ACT, 3, 1));
    after(32, row(ROW_ACT, 2, 1));
    expect_count("REFpb then ACTs at tRRD and tRFCpb", 0);
    settle();

    // busy extension
    busy_before = busy_seen.size();
    u_dev.extend_busy(100);
    step(row(ROW_REF));
    after(101, row(ROW_ACT, 0, 1));
    check("busy held for 100 cycles", busy_seen.size() - busy_before == 100);
    check("busy starts after REF", busy_seen[busy_before] == last - 100);
    expect_count("ACT after busy falls", 0);
    settle();

    // busy timeout takes the refresh as ended
    u_dev.set_busy_limit(50);
    u_dev.extend_busy(200);
    step(row(ROW_REF));
    after(72 + 50, row(ROW_ACT, 0, 1));
    check("busy overrun counted", u_dev.busy_overruns() == 1);
    expect_count("ACT after busy timeout", 0);
    u_dev.set_busy_limit(REFRESH_DEFAULT.busy_limit);
    idle(200);
    settle();

    // a REFpb issued under the busy of another ends when busy falls
    u_dev.extend_busy(100);
    step(row(ROW_REFPB, 2));
    after(4, row(ROW_REFPB, 4));
    after(97, row(ROW_ACT, 4, 1));
    expect_count("REFpb under busy then ACT when busy falls", 0);
    settle();
  endtask

  task automatic legal_modes();
    step(row(ROW_MRS, 3, 8'h5a));
    after(4, row(ROW_ACT, 0, 1));
    check("mode register written", u_dev.mode_register(3) == 8'h5a);
    expect_count("MRS then ACT at tMRD", 0);
    settle();

    step(row(ROW_PDE));
    check("in power-down", u_dev.in_power_down());
    after(2, row(ROW_SRX));
    after(1, row(ROW_PDX));
    after(3, row(ROW_ACT, 0, 1));
    expect_count("power-down exit", 0);
    settle();

    step(row(ROW_SRE));
    check("in self-refresh", u_dev.in_self_refresh());
    after(2, row(ROW_PDX));
    after(1, row(ROW_SRX));
    after(76, row(ROW_ACT, 0, 1));
    expect_count("self-refresh exit", 0);
    after(30, row(ROW_PDX));
    after(1, row(ROW_SRX));
    expect_count("exits outside low power", 0);
    settle();

    // backdoor entry for reset tests
    step(row(ROW_ACT, 4, 4));
    u_dev.enter_self_refresh();
    idle(10);
    step(row(ROW_PDX));
    after(1, row(ROW_SRX));
    after(76, row(ROW_ACT, 4, 4));
    expect_count("forced self-refresh", 0);
    settle();
    u_dev.enter_power_down();
    idle(10);
    step(row(ROW_PDX));
    after(3, row(ROW_ACT, 4, 4));
    expect_count("forced power-down", 0);
    settle();
  endtask

  task automatic legal_parity();
    logic        [BURST_W-1:0] data;
    longint                    failing;
    int unsigned               reports;
    data    = random_burst();
    reports = par_seen.size();
    step(row(ROW_ACT, 6, 1));
    u_dev.inject_parity_error();
    after(12, row(ROW_NOP), col(COL_WR, 6, 0), data, '1);
    failing = last;
    after(8, row(ROW_NOP), col(COL_RD, 6, 0));
    check("device ignoring", u_dev.ignoring_commands());
    idle(2);
    pulse_clear();
    after(2, row(ROW_NOP), col(COL_RD, 6, 0));
    expect_read("write ignored after parity error", last + RL, fill(6, 1, 0));
    expect_no_read("ignored read", failing, last + RL - 1);
    check("one parity report", par_seen.size() - reports == 1);
    check("parity report at PAR_LAT", par_seen[reports] == failing + PAR_LAT);
    check("device listening", !u_dev.ignoring_commands());
    check("one injection used", u_dev.injected_parity_errors() == 1);
    expect_count("injected parity error", 0);

    // a different latency, and a NOP cycle is never the injected one
    u_dev.set_par_lat(7);
    u_dev.inject_parity_error();
    idle(5);
    step(row(ROW_NOP), col(COL_RD, 6, 0));
    failing = last;
    idle(10);
    check("PAR_LAT of 7", par_seen[par_seen.size()-1] == failing + 7);
    pulse_clear();
    u_dev.set_par_lat(PAR_LAT);
    expect_count("parity latency setting", 0);
    settle();
  endtask

  // injection by kind and count, after a clear, at a chosen cycle and at a rate
  task automatic legal_injection();
    logic        [BURST_W-1:0] data;
    int unsigned               reports;
    int unsigned               injected;
    longint                    failing;
    row_cmd_t                  logged;
    data     = random_burst();
    reports  = par_seen.size();
    injected = u_dev.injected_parity_errors();

    u_dev.inject_on("ACT", 2);
    step(row(ROW_ACT, 0, 1));
    after(4, row(ROW_ACT, 4, 1));
    failing = last;
    after(4, row(ROW_ACT, 8, 1));
    idle(PAR_LAT);
    check("report for the second ACT",
          par_seen.size() - reports == 1 && par_seen[reports] == failing + PAR_LAT);
    logged = u_dev.last_injected_row();
    check("injected ACT logged", logged.op == ROW_ACT && logged.bank == 4);
    check("ignoring after the injected ACT", u_dev.ignoring_commands());
    pulse_clear();
    after(2, row(ROW_ACT, 8, 2));
    after(4, row(ROW_ACT, 4, 3));
    expect_count("ACTs after an injected ACT were ignored", 0);
    settle();

    // counting starts after the next clear, on a row that already holds data
    u_dev.inject_on("WR", 1, 1'b1);
    step(row(ROW_ACT, 0, 5));
    after(12, row(ROW_NOP), col(COL_WR, 0, 1), data, '1);
    check("no injection before the clear", !u_dev.ignoring_commands());
    idle(2);
    pulse_clear();
    after(2, row(ROW_NOP), col(COL_WR, 0, 2), data, '1);
    check("first WR after the clear failed", u_dev.ignoring_commands());
    check("ignored write recorded", u_dev.was_ignored_write(col(COL_WR, 0, 2), data, '1, 1 << 30));
    check("executed write not recorded", !u_dev.was_ignored_write(
          col(COL_WR, 0, 1), data, '1, 1 << 30));
    idle(PAR_LAT);
    pulse_clear();

    // only a write with an enable low counts as partial
    u_dev.inject_on("WR_PARTIAL");
    after(4, row(ROW_NOP), col(COL_WR, 0, 3), data, '1);
    check("full write passes a partial-write injection", !u_dev.ignoring_commands());
    after(1, row(ROW_NOP), col(COL_WR, 0, 4), data, 32'h0000_ffff);
    check("partial write failed", u_dev.ignoring_commands());
    idle(PAR_LAT);
    pulse_clear();

    // a report on an idle cycle
    reports = par_seen.size();
    u_dev.inject_at(u_dev.cycle_now() + 3, "report");
    idle(4);
    check("report-only injection on an idle cycle", u_dev.ignoring_commands());
    idle(PAR_LAT);
    check("one report for it", par_seen.size() - reports == 1);
    pulse_clear();

    // every command cycle at a rate of one in one
    u_dev.inject_random(1_000_000);
    idle(3);
    check("idle cycles pass a random injection", !u_dev.ignoring_commands());
    after(2, row(ROW_NOP), col(COL_RD, 0, 1));
    check("random injection", u_dev.ignoring_commands());
    u_dev.inject_cancel();
    idle(PAR_LAT);
    pulse_clear();
    check("five injections", u_dev.injected_parity_errors() - injected == 5);
    expect_count("injection", 0);
    settle();
  endtask

  task automatic legal_retention();
    logic [BURST_W-1:0] data;
    data = random_burst();
    u_dev.set_postpone_max(0);
    u_dev.set_retention_scale(2048);

    // 4 REFs sweep every bank, nominal retention 6250 cycles
    step(row(ROW_ACT, 0, 10));
    after(12, row(ROW_NOP), col(COL_WR, 0, 0), data, '1);
    after(20, row(ROW_PRE, 0));
    repeat (8) after(1500, row(ROW_REF));
    after(100, row(ROW_ACT, 0, 10));
    after(12, row(ROW_NOP), col(COL_RD, 0, 0));
    expect_read("refreshed row keeps data", last + RL, data);
    after(10, row(ROW_PRE, 0));
    expect_count("rows refreshed within retention", 0);

    // no ageing in self-refresh
    after(100, row(ROW_SRE));
    idle(10000);
    after(1, row(ROW_SRX));
    after(80, row(ROW_ACT, 0, 10));
    after(12, row(ROW_NOP), col(COL_RD, 0, 0));
    expect_read("self-refresh keeps data", last + RL, data);
    after(10, row(ROW_PRE, 0));
    expect_count("self-refresh pauses ageing", 0);

    // the postponement allowance
    u_dev.set_postpone_max(1);
    u_dev.set_retention_scale(2048);
    idle(7000);
    step(row(ROW_ACT, 0, 10));
    after(20, row(ROW_PRE, 0));
    expect_count("age within retention plus one tREFI", 0);
    u_dev.set_postpone_max(8);
    u_dev.set_retention_scale(1);
    settle();
  endtask

  task automatic illegal_retention();
    logic        [BURST_W-1:0] data;
    logic        [BURST_W-1:0] decayed;
    int unsigned               flips;
    data = random_burst();
    u_dev.set_postpone_max(0);
    u_dev.set_retention_scale(2048);

    step(row(ROW_ACT, 1, 20));
    after(12, row(ROW_NOP), col(COL_WR, 1, 2), data, '1);
    after(20, row(ROW_PRE, 1));
    idle(7000);
    step(row(ROW_ACT, 1, 20));
    after(12, row(ROW_NOP), col(COL_RD, 1, 2));
    decayed = u_dev.peek_burst(1, 20, 2);
    expect_read("decayed data returned", last + RL, decayed);
    flips = $countones(decayed ^ data);
    check("two flips per word", flips == 8);
    after(20, row(ROW_PRE, 1));
    expect_count("row past retention at ACT", 1);

    // every one of the 64 counter positions is stale, and five rows written earlier hold data
    // (bank 0 rows 1, 5 and 10, bank 3 row 8, bank 7 row 100)
    u_dev.final_check();
    expect_count("final check after refresh stopped", 64 + 5);

    // faster ageing at 2X
    u_dev.set_retention_scale(2048);
    step(row(ROW_ACT, 2, 40));
    after(12, row(ROW_NOP), col(COL_WR, 2, 0), data, '1);
    after(20, row(ROW_PRE, 2));
    u_dev.set_temp_rate(2);
    idle(3200);
    step(row(ROW_ACT, 2, 40));
    after(20, row(ROW_PRE, 2));
    u_dev.set_temp_rate(1);
    expect_count("row past retention at 2X", 1);

    // weak rows keep a quarter, checked when the refresh counter passes them
    u_dev.set_retention_scale(2048);
    u_dev.poke_burst(2, 30, 0, data);
    u_dev.set_weak_row(2, 30);
    repeat (4) after(300, row(ROW_REF));
    after(500, row(ROW_REF));
    expect_count("weak row within a quarter", 0);
    repeat (4) after(500, row(ROW_REF));
    expect_count("weak row past a quarter at REF", 1);
    settle();
  endtask

  // each case leaves the device settled, and its count is what it breaks
  task automatic illegal_commands();
    cfg_timing_t timing;

    step(row(ROW_ACT, 0, 1));
    after(30, row(ROW_ACT, 0, 2));
    expect_count("ACT to an open bank", 1);
    settle();

    step(row(ROW_NOP), col(COL_RD, 0, 0));
    expect_read("closed-bank read still returns", last + RL, CLOSED_READ);
    expect_count("RD to a closed bank", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(11, row(ROW_NOP), col(COL_WR, 0, 0), random_burst(), '1);
    expect_count("tRCD", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(16, row(ROW_PRE, 0));
    expect_count("tRAS", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(17, row(ROW_PRE, 0));
    after(7, row(ROW_ACT, 0, 1));
    expect_count("tRP", 1);
    settle();

    timing = TIMING_DEFAULT;
    timing.trc = 30;
    u_dev.set_timing(timing);
    step(row(ROW_ACT, 0, 1));
    after(17, row(ROW_PRE, 0));
    after(8, row(ROW_ACT, 0, 1));
    expect_count("tRC", 1);
    settle();

    timing = TIMING_DEFAULT;
    timing.trrd_l = 6;
    u_dev.set_timing(timing);
    step(row(ROW_ACT, 0, 1));
    after(4, row(ROW_ACT, 1, 1));
    after(4, row(ROW_ACT, 4, 1));
    expect_count("tRRD_L", 1);
    settle();
    u_dev.set_timing(TIMING_DEFAULT);

    step(row(ROW_ACT, 0, 1));
    after(3, row(ROW_ACT, 4, 1));
    expect_count("tRRD_S", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(4, row(ROW_ACT, 4, 1));
    after(4, row(ROW_ACT, 8, 1));
    after(4, row(ROW_ACT, 12, 1));
    after(4, row(ROW_ACT, 1, 1));
    expect_count("tFAW", 1);
    settle();

    timing = TIMING_DEFAULT;
    timing.tccd_l = 2;
    u_dev.set_timing(timing);
    step(row(ROW_ACT, 0, 1));
    after(4, row(ROW_ACT, 1, 1));
    after(4, row(ROW_ACT, 4, 1));
    after(12, row(ROW_NOP), col(COL_RD, 0, 0));
    after(1, row(ROW_NOP), col(COL_RD, 4, 0));
    after(1, row(ROW_NOP), col(COL_RD, 1, 0));
    after(1, row(ROW_NOP), col(COL_RD, 0, 1));
    after(2, row(ROW_NOP), col(COL_RD, 1, 1));
    expect_count("tCCD_L", 1);
    settle();
    u_dev.set_timing(TIMING_DEFAULT);

    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_WR, 0, 0), random_burst(), '1);
    after(7, row(ROW_NOP), col(COL_RD, 0, 0));
    expect_count("tWTR", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_RD, 0, 0));
    after(6, row(ROW_NOP), col(COL_WR, 0, 0), random_burst(), '1);
    expect_count("tRTW", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(20, row(ROW_NOP), col(COL_RD, 0, 0));
    after(2, row(ROW_PRE, 0));
    expect_count("tRTP", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_WR, 0, 0), random_burst(), '1);
    after(11, row(ROW_PRE, 0));
    expect_count("tWR", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_RDA, 0, 0));
    after(1, row(ROW_NOP), col(COL_RD, 0, 1));
    expect_count("RD to a precharging bank", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_RDA, 0, 0));
    after(3, row(ROW_PRE, 0));
    expect_count("PRE before auto-precharge", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_RDA, 0, 0));
    after(3, row(ROW_ACT, 0, 2));
    expect_count("ACT before auto-precharge (tRP and tRC)", 2);
    settle();

    // refresh
    step(row(ROW_ACT, 0, 1));
    after(30, row(ROW_REF));
    expect_count("REF with a bank open", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(17, row(ROW_PREA));
    after(7, row(ROW_REF));
    expect_count("REF before tRP", 1);
    settle();

    step(row(ROW_REF));
    after(71, row(ROW_ACT, 0, 1));
    expect_count("tRFC to ACT", 1);
    settle();

    step(row(ROW_REF));
    after(10, row(ROW_PRE, 0));
    expect_count("tRFC to PRE", 1);
    settle();

    u_dev.extend_busy(100);
    step(row(ROW_REF));
    after(100, row(ROW_ACT, 0, 1));
    expect_count("ACT while busy", 1);
    settle();

    u_dev.extend_busy(100);
    step(row(ROW_REFPB, 2));
    after(4, row(ROW_REFPB, 4));
    after(40, row(ROW_ACT, 4, 1));
    expect_count("ACT under busy of another REFpb", 1);
    settle();

    step(row(ROW_ACT, 2, 1));
    after(30, row(ROW_REFPB, 2));
    expect_count("REFpb with its bank open", 1);
    settle();

    step(row(ROW_REFPB, 2));
    after(35, row(ROW_ACT, 2, 1));
    expect_count("tRFCpb", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(2, row(ROW_REFPB, 1));
    expect_count("REFpb inside tRRD", 1);
    settle();

    // mode registers
    step(row(ROW_ACT, 0, 1));
    after(20, row(ROW_MRS, 1, 1));
    expect_count("MRS with a bank open", 1);
    settle();

    step(row(ROW_MRS, 1, 2));
    after(3, row(ROW_ACT, 0, 1));
    expect_count("tMRD", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(17, row(ROW_PRE, 0));
    after(3, row(ROW_MRS, 1, 3));
    expect_count("MRS before tRP", 1);
    settle();

    // power
    step(row(ROW_ACT, 0, 1));
    after(12, row(ROW_NOP), col(COL_RD, 0, 0));
    after(8, row(ROW_PDE));
    after(2, row(ROW_PDX));
    expect_count("PDE with a read burst in flight", 1);
    settle();

    step(row(ROW_PDE));
    after(2, row(ROW_ACT, 0, 1));
    after(1, row(ROW_NOP), col(COL_RD, 0, 0));
    after(1, row(ROW_PDX));
    expect_count("ACT and RD in power-down", 2);
    settle();

    step(row(ROW_PDE));
    after(1, row(ROW_PDX));
    expect_count("tPD", 1);
    settle();

    step(row(ROW_PDE));
    after(2, row(ROW_PDX));
    after(2, row(ROW_ACT, 0, 1));
    expect_count("tXP", 1);
    settle();

    step(row(ROW_ACT, 0, 1));
    after(20, row(ROW_SRE));
    after(2, row(ROW_SRX));
    after(76, row(ROW_PRE, 0));
    expect_count("SRE with a bank open", 1);
    settle();

    step(row(ROW_SRE));
    after(1, row(ROW_SRX));
    expect_count("tCKSRE", 1);
    settle();

    step(row(ROW_SRE));
    after(2, row(ROW_SRX));
    after(75, row(ROW_ACT, 0, 1));
    expect_count("tXS", 1);
    settle();

    // records
    step(row(ROW_NOP), col(COL_FWD, 0, 0));
    expect_count("forwarded read on the port", 1);
    settle();

    step(row(ROW_ACT, 20, 1));
    expect_count("bank out of range", 1);
    settle();

    step(row(ROW_ACT, 0, 1 << ROW_BITS));
    expect_count("row out of range", 1);
    settle();

    step(row(ROW_PREA, 3));
    expect_count("unused field set", 1);
    settle();

    step(row(ROW_NOP), col(COL_NOP), '0, 32'h1);
    expect_count("write enables without a write", 1);
    settle();
  endtask

  task automatic illegal_parity();
    row_cmd_t    bad;
    int unsigned reports;
    reports = par_seen.size();
    bad = row(ROW_ACT, 0, 1);
    bad.par = ~bad.par;
    step(bad);
    idle(PAR_LAT + 1);
    check("parity report for bad record", par_seen.size() - reports == 1);
    check("parity report time", par_seen[reports] == last + PAR_LAT);
    pulse_clear();
    after(2, row(ROW_ACT, 0, 1));
    expect_count("bad parity, and the ACT was ignored", 1);
    settle();

    // the clear takes effect from the next cycle
    u_dev.inject_parity_error();
    step(row(ROW_ACT, 0, 1));
    idle(10);
    par_clear <= 1'b1;
    step(row(ROW_ACT, 0, 1));
    par_clear <= 1'b0;
    after(2, row(ROW_ACT, 1, 1));
    expect_count("command in the clear cycle", 1);
    settle();

    // the same holds while the device listens
    par_clear <= 1'b1;
    step(row(ROW_ACT, 2, 1));
    par_clear <= 1'b0;
    after(2, row(ROW_ACT, 2, 1));
    expect_count("command beside a clear while listening", 1);
    settle();
  endtask

  initial begin
    row_cmd   = row(ROW_NOP);
    col_cmd   = col(COL_NOP);
    wdata     = '0;
    wben      = '0;
    par_clear = 1'b0;
    idle(2);

    legal_data_path();
    legal_activates();
    legal_refresh();
    legal_modes();
    legal_parity();
    legal_injection();
    legal_retention();

    u_dev.expect_violations(1'b1);
    illegal_commands();
    illegal_parity();
    illegal_retention();
    u_dev.expect_violations(1'b0);

    if (failures != 0) $error("tb_dev_model: FAILED with %0d errors", failures);
    else $display("tb_dev_model: PASSED at cycle %0d", cycle);
    $finish;
  end

endmodule
