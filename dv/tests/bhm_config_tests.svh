// further registers
localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_IRQ_SET = 12'h018;
localparam logic [APB_ADDR_W-1:0] REG_REF_LIMIT = 12'h0c4;
localparam logic [APB_ADDR_W-1:0] REG_REF_STAT0 = 12'h0e0;
localparam logic [APB_ADDR_W-1:0] REG_REF_STAT_STRIDE = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_INIT_CTRL = 12'h180;
localparam logic [APB_ADDR_W-1:0] REG_INIT_STEP0 = 12'h1c0;

localparam int unsigned TIM_REGS = 8;
localparam int unsigned MODE_REGISTERS = 16;
localparam longint COMMIT_TIMEOUT = 40000;
localparam longint PENDING_CLEAR_LIMIT = 64;
// the channel may clear PENDING when it chooses the REF, a few cycles before the record reaches the
// port, and a poll samples up to two cycles after it starts
localparam longint PENDING_LEAD = 6;
localparam logic [31:0] SCHED_WM_MASK = 32'h003f_7f7f;
localparam logic [31:0] SCHED_AGE_MASK = 32'h0000_0fff;
localparam logic [31:0] SCHED_PAGE_MASK = 32'h83ff_03ff;

// slower set, safe to swap in at an all-bank REF because tRFC outlasts every old gap
localparam cfg_timing_t TIMING_SLOW = '{
    trcd: 8'd16,
    trp: 8'd12,
    tras: 8'd26,
    trc: 8'd38,
    trrd_l: 8'd6,
    trrd_s: 8'd3,
    tfaw: 8'd30,
    twtr: 8'd6,
    twr: 8'd12,
    trtp: 8'd5,
    tccd_l: 8'd3,
    tccd_s: 8'd2,
    trtw: 8'd17,
    rl: 8'd16,
    wl: 8'd4,
    tmrd: 8'd6,
    trfc: 10'd72,
    trfcpb: 10'd36,
    trefi: 16'd1562,
    txp: 8'd3,
    txs: 10'd76,
    tpd: 8'd2,
    tcksre: 8'd2
};

// long tFAW and tRFC, only loaded by the initialization REF
localparam cfg_timing_t TIMING_WIDE = '{
    trcd: 8'd14,
    trp: 8'd10,
    tras: 8'd30,
    trc: 8'd44,
    trrd_l: 8'd9,
    trrd_s: 8'd2,
    tfaw: 8'd90,
    twtr: 8'd9,
    twr: 8'd14,
    trtp: 8'd6,
    tccd_l: 8'd4,
    tccd_s: 8'd2,
    trtw: 8'd20,
    rl: 8'd16,
    wl: 8'd6,
    tmrd: 8'd10,
    trfc: 10'd120,
    trfcpb: 10'd60,
    trefi: 16'd1562,
    txp: 8'd5,
    txs: 10'd130,
    tpd: 8'd3,
    tcksre: 8'd4
};

// refresh commands seen on each lane
longint config_refresh_count[NUM_PC];
longint config_load_cycle[NUM_PC];
longint config_clear_cycle[NUM_PC];
bit config_traffic_on = 1'b0;
bit config_irq_quiet = 1'b0;

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) config_refresh_count[pc] = 0;
end

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (rst_n && phy_row_cmd[pc].op inside {ROW_REF, ROW_REFPB}) begin
      config_refresh_count[pc] <= config_refresh_count[pc] + 1;
    end
  end
end

always @(negedge clk) begin
  if (config_irq_quiet && irq === 1'b1) begin
    config_irq_quiet = 1'b0;
    test_fail($sformatf("irq_o high at cycle %0d with every interrupt disabled", cycle));
  end
end

// per-lane device access
task automatic device_set_timing(int unsigned pc, cfg_timing_t timing);
  if (pc == 0) g_dev[0].u_dev.set_timing(timing);
  else g_dev[1].u_dev.set_timing(timing);
endtask

task automatic device_extend_busy(int unsigned pc, int unsigned cycles);
  if (pc == 0) g_dev[0].u_dev.extend_busy(cycles);
  else g_dev[1].u_dev.extend_busy(cycles);
endtask

function automatic logic [7:0] device_mode_register(int unsigned pc, int unsigned index);
  return (pc == 0) ? g_dev[0].u_dev.mode_register(index) : g_dev[1].u_dev.mode_register(index);
endfunction

function automatic int unsigned device_busy_overruns(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.busy_overruns() : g_dev[1].u_dev.busy_overruns();
endfunction

task automatic set_device_scale(int unsigned scale);
  g_dev[0].u_dev.set_retention_scale(scale);
  g_dev[1].u_dev.set_retention_scale(scale);
endtask

task automatic set_device_postpone(int unsigned count);
  g_dev[0].u_dev.set_postpone_max(count);
  g_dev[1].u_dev.set_postpone_max(count);
endtask

task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
  bit slverr;
  u_apb.read(addr, data, slverr);
  if (slverr) test_fail($sformatf("apb read %h answered with an error", addr));
endtask

function automatic logic [APB_ADDR_W-1:0] ref_stat(int unsigned pc, int unsigned index);
  return REG_REF_STAT0 + APB_ADDR_W'(pc) * REG_REF_STAT_STRIDE + APB_ADDR_W'(4 * index);
endfunction

// timing set registers
function automatic logic [31:0] tim_word(cfg_timing_t timing, int unsigned index);
  case (index)
    0: return {timing.trc, timing.tras, timing.trp, timing.trcd};
    1: return {timing.twtr, timing.tfaw, timing.trrd_s, timing.trrd_l};
    2: return {timing.tccd_s, timing.tccd_l, timing.trtp, timing.twr};
    3: return {timing.tmrd, timing.wl, timing.rl, timing.trtw};
    4: return {6'b0, timing.trfcpb, 6'b0, timing.trfc};
    5: return {16'b0, timing.trefi};
    6: return {8'b0, timing.tcksre, timing.tpd, timing.txp};
    default: return {22'b0, timing.txs};
  endcase
endfunction

task automatic program_timing(cfg_timing_t timing);
  for (int i = 0; i < TIM_REGS; i++) begin
    reg_write(REG_TIM0 + APB_ADDR_W'(4 * i), tim_word(timing, i));
  end
  for (int i = 0; i < TIM_REGS; i++) begin
    reg_expect(REG_TIM0 + APB_ADDR_W'(4 * i), tim_word(timing, i), $sformatf("TIM%0d", i));
  end
endtask

// the device takes the new set right after it executes the lane's first REF
task automatic follow_commit(int unsigned pc, cfg_timing_t timing, longint deadline);
  config_load_cycle[pc] = -1;

  // the record on the port at the commit was chosen before it
  @(negedge clk);
  while (cycle < deadline) begin
    @(negedge clk);
    if (phy_row_cmd[pc].op == ROW_REF) begin
      config_load_cycle[pc] = cycle;
      @(negedge clk);
      device_set_timing(pc, timing);
      return;
    end
  end
endtask

task automatic poll_pending(longint deadline);
  logic [31:0] data;
  longint start;
  config_clear_cycle = '{default: -1};
  while (cycle < deadline) begin
    start = cycle;
    reg_read(REG_TIM_COMMIT, data);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (!data[8+pc] && config_clear_cycle[pc] < 0) config_clear_cycle[pc] = start;
    end
    if (data[9:8] == 2'b00) break;
  end
endtask

task automatic check_commit(string name);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("commit %s: pc%0d REF at cycle %0d, PENDING seen clear at cycle %0d", name, pc,
             config_load_cycle[pc], config_clear_cycle[pc]);
    if (config_load_cycle[pc] < 0) begin
      test_fail($sformatf("commit %s: no all-bank REF on pc%0d", name, pc));
    end else if (config_clear_cycle[pc] < 0) begin
      test_fail($sformatf("commit %s: PENDING of pc%0d never cleared", name, pc));
    end else if (config_clear_cycle[pc] < config_load_cycle[pc] - PENDING_LEAD) begin
      test_fail($sformatf(
                "commit %s: PENDING of pc%0d cleared at cycle %0d, before its REF at cycle %0d",
                name,
                pc,
                config_clear_cycle[pc],
                config_load_cycle[pc]
                ));
    end else if (config_clear_cycle[pc] > config_load_cycle[pc] + PENDING_CLEAR_LIMIT) begin
      test_fail($sformatf(
                "commit %s: PENDING of pc%0d still set %0d cycles after its REF",
                name,
                pc,
                config_clear_cycle[pc] - config_load_cycle[pc]
                ));
    end
  end
endtask

task automatic commit_timing(cfg_timing_t timing, string name);
  longint deadline;
  bit slverr;
  reg_write(REG_TIM_COMMIT, 32'h1);
  deadline = cycle + COMMIT_TIMEOUT;
  fork
    follow_commit(0, timing, deadline);
    follow_commit(1, timing, deadline);
    begin
      u_apb.write(REG_TIM0, ~tim_word(timing, 0), slverr);
      if (!slverr && (config_load_cycle[0] < 0 || config_load_cycle[1] < 0)) begin
        test_fail("a TIM0 write with a commit pending was accepted");
      end
      reg_expect(REG_TIM0, tim_word(timing, 0), "TIM0 after a write while pending");
      poll_pending(deadline);
    end
  join
  check_commit(name);
endtask

// random traffic on a few hot pages, with idle gaps so that refreshes can be pulled in
task automatic background_traffic(int unsigned write_pct, int unsigned depth);
  logic [AXI_ADDR_W-1:0] hot[$];
  for (int i = 0; i < 6; i++) hot.push_back(random_page());
  while (config_traffic_on) begin
    throttle(depth);
    if ($urandom_range(3) == 0) issue_random(random_id(16), random_page(), 4, write_pct);
    else issue_random(random_id(16), hot[$urandom_range(hot.size()-1)], 4, write_pct);
    if ($urandom_range(299) == 0) begin
      wait_idle();
      wait_cycles($urandom_range(1500));
    end else begin
      wait_cycles($urandom_range(6));
    end
  end
endtask

// shadow set committed under traffic, slower first and then back to the reset set
task automatic test_timing_commit(bit all_bank);
  int unsigned span;
  if (!$value$plusargs("SPAN=%d", span)) span = 4;
  if (all_bank) set_all_bank_refresh();
  wait_init();
  u_axi.set_gaps(10, 10, 10, 20, 20);
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 12);
    begin
      // traffic periods scale with +SPAN, 4 giving their full length
      wait_cycles($urandom_range(1500 * span, 375 * span));
      program_timing(TIMING_SLOW);
      commit_timing(TIMING_SLOW, "slow");
      wait_cycles($urandom_range(3000 * span, 1000 * span));
      program_timing(TIMING_DEFAULT);
      commit_timing(TIMING_DEFAULT, "default");
      wait_cycles($urandom_range(1500 * span, 500 * span));
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
endtask

// programmed sequence with mode-register writes, and a set loaded by its first REF
task automatic test_init_sequence(cfg_timing_t timing);
  init_step_t steps[INIT_STEPS];
  logic [7:0] expected[MODE_REGISTERS];
  logic [31:0] data;
  longint start;
  bit slverr;
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 800;
  force phy_init_done = 1'b0;
  wait_cycles(2);
  reg_expect(REG_STATUS, 32'h0, "STATUS before training");

  // sequence and its expected mode registers
  foreach (expected[i]) expected[i] = 8'h00;
  steps[0] = '{op: INIT_PREA, mr: 4'd0, value: 8'd0, wait_cycles: 16'd2};
  for (int i = 1; i < INIT_STEPS; i++) begin
    steps[i] = '{
        op: INIT_MRS,
        mr: 4'($urandom_range(MODE_REGISTERS - 1)),
        value: 8'($urandom()),
        wait_cycles: 16'($urandom_range(3))
    };
  end
  steps[12] = '{op: INIT_REF, mr: 4'd0, value: 8'd0, wait_cycles: 16'd0};
  steps[13] = '{op: INIT_REF, mr: 4'd0, value: 8'd0, wait_cycles: 16'd5};
  steps[15] = '{op: INIT_WAIT, mr: 4'd0, value: 8'd0, wait_cycles: 16'd20};
  for (int i = 0; i < INIT_STEPS; i++) begin
    if (steps[i].op == INIT_MRS) expected[steps[i].mr] = steps[i].value;
    reg_write(REG_INIT_STEP0 + APB_ADDR_W'(4 * i), 32'(steps[i]));
  end
  for (int i = 0; i < INIT_STEPS; i++) begin
    reg_expect(REG_INIT_STEP0 + APB_ADDR_W'(4 * i), 32'(steps[i]), $sformatf("INIT_STEP%0d", i));
  end

  // a count above 16 is refused
  u_apb.write(REG_INIT_CTRL, 32'd17, slverr);
  if (!slverr) test_fail("INIT_CTRL.STEP_COUNT of 17 accepted");
  reg_expect(REG_INIT_CTRL, 32'd4, "INIT_CTRL after a refused write");
  reg_write(REG_INIT_CTRL, 32'(INIT_STEPS));

  program_timing(timing);
  reg_write(REG_TIM_COMMIT, 32'h1);
  reg_expect(REG_TIM_COMMIT, 32'h300, "TIM_COMMIT before training");
  fork
    follow_commit(0, timing, cycle + COMMIT_TIMEOUT);
    follow_commit(1, timing, cycle + COMMIT_TIMEOUT);
  join_none
  release phy_init_done;

  start = cycle;
  do reg_read(REG_STATUS, data); while (!data[0] && cycle - start < 20000);
  if (!data[0]) test_fail("STATUS.INIT_DONE not set 20000 cycles after training");
  wait fork;
  check_init_load();
  reg_expect(REG_TIM_COMMIT, 32'h0, "TIM_COMMIT after initialization");
  for (int pc = 0; pc < NUM_PC; pc++) begin
    for (int i = 0; i < MODE_REGISTERS; i++) begin
      if (device_mode_register(pc, i) !== expected[i]) begin
        test_fail($sformatf(
                  "pc%0d MR%0d holds %h after initialization, expected %h",
                  pc,
                  i,
                  device_mode_register(
                      pc, i
                  ),
                  expected[i]
                  ));
      end
    end
  end

  // traffic under the loaded set
  u_axi.set_gaps(10, 10, 10, 20, 20);
  random_traffic(count, 32, 4, 8, 50);
  wait_idle();
endtask

task automatic check_init_load();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("init: pc%0d first REF at cycle %0d", pc, config_load_cycle[pc]);
    if (config_load_cycle[pc] < 0) test_fail($sformatf("init: no REF on pc%0d", pc));
  end
endtask

// reads the refresh status of both lanes and checks it against the limits and the temperature
task automatic check_refresh_status(int unsigned postpone_max, int unsigned pullin_max, int shift);
  logic [31:0] data;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(ref_stat(pc, 0), data);
    if (data[4:0] > postpone_max) begin
      test_fail($sformatf("pc%0d owes %0d refreshes, limit %0d", pc, data[4:0], postpone_max));
    end
    if (data[12:8] > pullin_max) begin
      test_fail($sformatf("pc%0d pulled in %0d refreshes, limit %0d", pc, data[12:8], pullin_max));
    end
    if (data[4:0] != 0 && data[12:8] != 0) begin
      test_fail($sformatf("pc%0d owes %0d and has %0d pulled in", pc, data[4:0], data[12:8]));
    end
    if (shift >= 0 && data[18:16] != 3'(shift)) begin
      test_fail($sformatf("pc%0d RATE_SHIFT %0d, expected %0d", pc, data[18:16], shift));
    end
  end
endtask

function automatic int shift_of(logic [1:0] code);
  return (code == 2'd0) ? 0 : (code == 2'd1) ? 1 : 2;
endfunction

// REF_COUNT must move with the refresh commands on the port
longint config_count_offset[NUM_PC];
bit config_count_known = 1'b0;

task automatic check_refresh_count();
  logic [31:0] data;
  longint seen;
  longint offset;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    seen = config_refresh_count[pc];
    reg_read(ref_stat(pc, 3), data);
    offset = longint'(data) - seen;
    if (!config_count_known) begin
      config_count_offset[pc] = offset;
    end else if (offset - config_count_offset[pc] > 1 || offset - config_count_offset[pc] < -1) begin
      test_fail($sformatf(
                "pc%0d REF_COUNT %0d, %0d refresh commands seen on the port since it read %0d less",
                pc,
                data,
                seen,
                config_count_offset[pc]
                ));
      config_count_offset[pc] = offset;
    end
  end
  config_count_known = 1'b1;
endtask

// refresh mode and temperature code changed at random times under traffic
task automatic test_refresh_switch();
  longint stop;
  logic [31:0] data;
  logic [31:0] ref_ctrl;
  int unsigned stable;
  int shift;
  int unsigned scale;
  longint cycles;
  int unsigned steps[3];
  steps = '{default: 0};
  if (!$value$plusargs("SCALE=%d", scale)) scale = 256;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 240000;
  set_device_scale(scale);
  stable = ($urandom_range(1) == 0) ? 32 : 400;
  reg_write(REG_REF_LIMIT, {16'd400, 16'(stable)});
  wait_init();
  shift = 0;
  ref_ctrl = 32'h0008_0801;
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  stop = cycle + cycles;
  fork
    background_traffic(50, 6);
    begin
      while (cycle < stop) begin
        case ($urandom_range(
            3
        ))
          0: begin
            steps[0]++;
            ref_ctrl[0] = ~ref_ctrl[0];
            reg_write(REG_REF_CTRL, ref_ctrl);
            reg_expect(REG_REF_CTRL, ref_ctrl, "REF_CTRL");
            $display("refresh_switch: per-bank %0b at cycle %0d", ref_ctrl[0], cycle);
          end
          1: begin
            // a code that flips back before it is stable must never be used
            logic [1:0] old_code;
            steps[1]++;
            old_code = temp_rate;
            #($urandom_range(2499) * 1ps);
            temp_rate = 2'($urandom_range(3));
            wait_cycles(stable / 2);
            temp_rate = old_code;
            wait_cycles(stable + 8);
            reg_read(REG_STATUS, data);
            if (data[5:4] != 2'(shift)) begin
              test_fail($sformatf(
                        "TEMP_SHIFT %0d after a short glitch, expected %0d", data[5:4], shift));
            end
          end
          default: begin
            logic [1:0] code;
            steps[2]++;
            code = 2'($urandom_range(3));
            #($urandom_range(2499) * 1ps);
            temp_rate = code;
            set_device_rate(code);
            wait_cycles(stable - 8);
            reg_read(REG_STATUS, data);
            if (data[5:4] != 2'(shift)) begin
              test_fail(
                  $sformatf(
                  "TEMP_SHIFT %0d before the new code was stable, expected %0d", data[5:4], shift));
            end
            wait_cycles(20);
            shift = shift_of(code);
            reg_read(REG_STATUS, data);
            if (data[5:4] != 2'(shift)) begin
              test_fail(
                  $sformatf(
                  "TEMP_SHIFT %0d once code %0d was stable, expected %0d", data[5:4], code, shift));
            end
          end
        endcase
        check_refresh_status(8, 8, shift);
        check_refresh_count();
        wait_cycles($urandom_range(15000, 500));
      end
      config_traffic_on = 1'b0;
    end
  join
  $display("refresh_switch: %0d mode switches, %0d code glitches, %0d code changes", steps[0],
           steps[1], steps[2]);
  foreach (steps[i]) begin
    if (steps[i] == 0) test_fail("refresh_switch: a kind of switch was never made");
  end
  temp_rate = 2'd0;
  set_device_rate(temp_rate);
  wait_idle();
endtask

// postponement and pull-in limits at their extremes, with an independent count of refreshes due
int unsigned config_allowance = 8;
int unsigned config_pulled_most;

// at scale 256 a sweep leaves only 16 cycles of retention margin at 1X, less than a REF takes to
// close its banks, so a limit of 0 is checked against an allowance of one interval
function automatic int unsigned allowance_of(int unsigned postpone_max);
  return (postpone_max == 0) ? 1 : postpone_max;
endfunction

task automatic run_limit_phase(logic per_bank, int unsigned postpone_max, int unsigned pullin_max,
                               logic [1:0] code, longint cycles);
  logic [31:0] data;
  longint start_cycle;
  longint start_count[NUM_PC];
  longint sample_cycle;
  longint sample_count;
  int unsigned settle;
  real per_command;
  real balance;
  real first_balance[NUM_PC];
  real balance_high;
  longint late_cycle;
  longint late_count;
  longint stop;
  int unsigned owed;
  int unsigned pulled;
  int unsigned owed_limit;
  int unsigned owed_most = 0;
  int unsigned pulled_most = 0;
  bit first;

  // rows refreshed under the old limit keep its allowance for one sweep at 1X
  settle = 6000;
  if (allowance_of(postpone_max) < config_allowance) begin
    settle = 40 * TIMING_DEFAULT.trefi;
  end else begin
    config_allowance = allowance_of(postpone_max);
  end
  set_device_postpone(config_allowance);
  reg_write(REG_REF_CTRL, {12'd0, 4'(pullin_max), 4'd0, 4'(postpone_max), 7'd0, per_bank});
  #($urandom_range(2499) * 1ps);
  temp_rate = code;
  set_device_rate(code);
  wait_cycles(settle);
  config_allowance = allowance_of(postpone_max);
  set_device_postpone(config_allowance);
  $display("limits: per-bank %0b postpone %0d pull-in %0d code %0d from cycle %0d", per_bank,
           postpone_max, pullin_max, code, cycle);

  // a limit of 0 still lets the refresh that has just come due be owed while its banks close
  owed_limit  = (postpone_max == 0) ? 1 : postpone_max;
  per_command = real'(TIMING_DEFAULT.trefi) / real'(1 << shift_of(code));
  if (per_bank) per_command = per_command / real'(NUM_BANKS);
  start_cycle = cycle;
  for (int pc = 0; pc < NUM_PC; pc++) start_count[pc] = config_refresh_count[pc];
  stop  = cycle + cycles;
  first = 1'b1;
  while (cycle < stop) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      sample_cycle = cycle;
      sample_count = config_refresh_count[pc];
      reg_read(ref_stat(pc, 0), data);
      owed = data[4:0];
      pulled = data[12:8];
      late_cycle = cycle;
      late_count = config_refresh_count[pc];
      if (owed > owed_most) owed_most = owed;
      if (pulled > pulled_most) pulled_most = pulled;
      if (owed > owed_limit) begin
        test_fail($sformatf(
                  "pc%0d owes %0d refreshes at cycle %0d, POSTPONE_MAX %0d",
                  pc,
                  owed,
                  sample_cycle,
                  postpone_max
                  ));
      end
      if (pulled > pullin_max) begin
        test_fail($sformatf(
                  "pc%0d pulled in %0d refreshes at cycle %0d, PULLIN_MAX %0d",
                  pc,
                  pulled,
                  sample_cycle,
                  pullin_max
                  ));
      end

      // Issued plus owed less pulled in, against the commands due by the clock. The status is
      // taken somewhere inside the register read, and refreshes issued meanwhile move the
      // count, so the balance is known only between the bounds from either end of the read.
      balance = real'(sample_count - start_count[pc]) + real'(owed) - real'(pulled) -
          real'(late_cycle - start_cycle) / per_command;
      balance_high = real'(late_count - start_count[pc]) + real'(owed) - real'(pulled) -
          real'(sample_cycle - start_cycle) / per_command;
      if (first) begin
        first_balance[pc] = (balance + balance_high) / 2.0;
      end else if (balance - first_balance[pc] > 2.0 || first_balance[pc] - balance_high > 2.0) begin
        test_fail($sformatf(
                  "pc%0d refresh balance drifted from %0.2f to %0.2f commands in %0d cycles",
                  pc,
                  first_balance[pc],
                  balance,
                  sample_cycle - start_cycle
                  ));
        first_balance[pc] = balance;
      end
    end
    first = 1'b0;
    wait_cycles($urandom_range(3));
  end
  $display("limits: most owed %0d, most pulled in %0d by cycle %0d", owed_most, pulled_most, cycle);
  config_pulled_most = pulled_most;
endtask

task automatic limits_setup();
  int unsigned scale;
  if (!$value$plusargs("SCALE=%d", scale)) scale = 256;
  set_device_scale(scale);
  reg_write(REG_REF_LIMIT, {16'd400, 16'd0});
  wait_init();
  u_axi.set_gaps(20, 20, 20, 10, 10);
endtask

task automatic test_refresh_limits(bit per_bank);
  limits_setup();
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 4);
    begin
      run_limit_phase(per_bank, 15, 15, 2'd0, 50000);
      run_limit_phase(per_bank, 15, 0, 2'd1, 50000);
      run_limit_phase(per_bank, 0, 15, 2'd2, 50000);
      run_limit_phase(per_bank, 15, 15, 2'd3, 50000);
      run_limit_phase(per_bank, 0, 0, 2'd0, 50000);
      run_limit_phase(per_bank, 1, 0, 2'd0, 50000);
      config_traffic_on = 1'b0;
    end
  join
  temp_rate = 2'd0;
  set_device_rate(temp_rate);
  wait_idle();
endtask

// one phase from +PER_BANK, +POSTPONE, +PULLIN, +CODE and +CYCLES, for reducing a failure
task automatic test_refresh_limit_phase();
  int unsigned per_bank;
  int unsigned postpone_max;
  int unsigned pullin_max;
  int unsigned code;
  int unsigned cycles;
  if (!$value$plusargs("PER_BANK=%d", per_bank)) per_bank = 0;
  if (!$value$plusargs("POSTPONE=%d", postpone_max)) postpone_max = 8;
  if (!$value$plusargs("PULLIN=%d", pullin_max)) pullin_max = 8;
  if (!$value$plusargs("CODE=%d", code)) code = 0;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 50000;
  limits_setup();
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 4);
    begin
      run_limit_phase(per_bank[0], postpone_max, pullin_max, code[1:0], cycles);
      config_traffic_on = 1'b0;
    end
  join
  if (config_pulled_most < pullin_max) begin
    test_fail($sformatf(
              "limits: at most %0d refreshes pulled in, PULLIN_MAX %0d never reached",
              config_pulled_most,
              pullin_max
              ));
  end
  temp_rate = 2'd0;
  set_device_rate(temp_rate);
  wait_idle();
endtask

// Queued host traffic in all-bank refresh, by default at 16X (+CODE=2 and a retention fallback
// with +FALLBACK=1), with no PHY update: owed REFs wait for the queue until refresh turns urgent
// (Refresh). Reads must keep completing, the owed count must stay within POSTPONE_MAX and the
// REFs issued must follow the rate.
localparam int unsigned URGENT_TRAFFIC_POSTPONE = 8;
localparam int unsigned URGENT_TRAFFIC_WINDOW = 2000;

task automatic test_refresh_urgent_traffic();
  int unsigned cycles;
  int unsigned code;
  int unsigned fallback;
  int unsigned rate;
  int unsigned owed;
  int unsigned owed_max[NUM_PC];
  int unsigned urgent_samples[NUM_PC];
  int unsigned start_owed[NUM_PC];
  longint start_count[NUM_PC];
  longint start_cycle;
  longint stop;
  longint window_start;
  longint window_lines;
  longint windows;
  real per_command;
  real due;
  real drift;
  logic [31:0] data;
  bit traffic_on;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
  if (!$value$plusargs("CODE=%d", code)) code = 2;
  if (!$value$plusargs("FALLBACK=%d", fallback)) fallback = 1;
  rate = (1 << shift_of(2'(code))) * ((fallback != 0) ? 4 : 1);
  reg_write(REG_REF_CTRL, {12'd0, 4'd0, 4'd0, 4'(URGENT_TRAFFIC_POSTPONE), 7'd0, 1'b0});
  set_device_postpone(URGENT_TRAFFIC_POSTPONE);
  wait_init();
  if (fallback != 0) begin
    ret_setup_scaled(255);
    ret_change(RET_BUSY);
  end else begin
    set_device_scale(128);
  end
  temp_rate = 2'(code);
  set_device_rate(2'(code));
  wait_cycles(2000);
  ret_expect_rate(shift_of(2'(code)), "urgent_traffic");

  // a busy timeout in busy mode starts a fallback of 255 clean sweeps
  if (fallback != 0) begin
    reg_write(REG_REF_LIMIT, {16'd60, 16'd400});
    dev_set_busy_limit(60);
    ret_hold_refresh(0, TIMING_DEFAULT.trfc + 100);
    wait_cycles(1500);
    reg_write(REG_REF_LIMIT, {16'd400, 16'd400});
    dev_set_busy_limit(400);
    ret_expect_rate(shift_of(2'(code)) + 2, "urgent_traffic in fallback");
  end
  per_command = real'(TIMING_DEFAULT.trefi) / real'(rate);
  $display("urgent_traffic: rate %0dX, all-bank interval %0.1f cycles", rate, per_command);

  // the master keeps the queues full, so no owed REF finds them empty
  u_axi.set_gaps(0, 0, 0, 0, 0);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    owed_max[pc] = 0;
    urgent_samples[pc] = 0;
    reg_read(ref_stat(pc, 0), data);
    start_owed[pc]  = data[4:0];
    start_count[pc] = config_refresh_count[pc];
  end
  start_cycle = cycle;
  stop = cycle + cycles;
  traffic_on = 1'b1;
  windows = 0;
  fork
    begin
      while (cycle < stop) replay_traffic(1, 4, 30, 32);
      traffic_on = 1'b0;
    end
    while (traffic_on) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        reg_read(ref_stat(pc, 0), data);
        owed = data[4:0];
        if (owed > owed_max[pc]) owed_max[pc] = owed;
        if (owed >= URGENT_TRAFFIC_POSTPONE - 1) urgent_samples[pc]++;
        if (owed > URGENT_TRAFFIC_POSTPONE) begin
          test_fail($sformatf(
                    "urgent_traffic: pc%0d owes %0d refreshes at cycle %0d, POSTPONE_MAX %0d",
                    pc,
                    owed,
                    cycle,
                    URGENT_TRAFFIC_POSTPONE
                    ));
        end
      end
      wait_cycles($urandom_range(20));
    end

    // reads complete in every window in which some are open
    while (traffic_on) begin
      window_start = cycle;
      window_lines = u_sb.lines_read;
      wait_cycles(URGENT_TRAFFIC_WINDOW);
      if (u_sb.reads_outstanding() != 0 && u_sb.lines_read == window_lines) begin
        test_fail($sformatf(
                  "urgent_traffic: no read completed from cycle %0d to %0d", window_start, cycle));
      end
      windows++;
    end
  join

  // REFs issued plus the change in the owed count, against the REFs due by the clock
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(ref_stat(pc, 0), data);
    due = real'(cycle - start_cycle) / per_command;
    drift = real'(config_refresh_count[pc] - start_count[pc]) + real'(data[4:0]) -
        real'(start_owed[pc]) - due;
    $display(
        "urgent_traffic: pc%0d, most owed %0d, %0d samples at the urgent point, %0d REFs, %0.1f due, drift %0.2f",
        pc, owed_max[pc], urgent_samples[pc], config_refresh_count[pc] - start_count[pc], due,
        drift);
    if (urgent_samples[pc] == 0) begin
      test_fail($sformatf(
                "urgent_traffic: pc%0d never owed %0d refreshes, the urgent point was not reached",
                pc,
                URGENT_TRAFFIC_POSTPONE - 1
                ));
    end
    if (drift > 2.0 || drift < -2.0)
      test_fail($sformatf("urgent_traffic: pc%0d refreshes drift by %0.2f", pc, drift));
  end
  $display("urgent_traffic: %0d windows of %0d cycles, %0d lines read", windows,
           URGENT_TRAFFIC_WINDOW, u_sb.lines_read);
  read_back_pages();
  if (dev_retention_violations() != 0) test_fail("urgent_traffic: rows lost");
endtask

// Refreshes on each lane and how the pseudo channel's one busy wire ends them, by the rule of
// Refresh, Temperature and busy: a refresh ends once its tRFC or tRFCpb has passed and busy is
// low, and a busy still high busy_limit cycles after that is a busy timeout, which ends it. The
// wire extends every refresh that is running, so with overlapping REFpb commands one busy can
// extend several and time out the earlier ones. Refreshes that end in the same cycle make one
// event, an extension with the longest length among them and a timeout if any of them reached
// the limit. By the Device rules a busy extends a refresh only if it was raised no later than
// tRFC - 4 (tRFCpb - 4) cycles after the record; a busy raised later than that but before the
// refresh would end may extend it or not.
typedef struct {
  longint index;
  longint due;
  bit     late;
} busy_refresh_t;

typedef struct {
  longint      index;
  longint      cycle;
  int unsigned length;
  bit          timeout;
  bit          late;
} busy_end_t;

typedef struct {
  int unsigned extensions;
  int unsigned timeouts;
  int unsigned refreshes;
  int unsigned longest;
} busy_counts_t;

// busy sampled in the cycle in which tRFC has passed counts as the first cycle of extension; a
// busy held for n cycles from a refresh of base b extends it by n + 1 - b cycles
localparam int BUSY_DUE_OFFSET = 0;
localparam int BUSY_RAISE_LEAD = 4;

int unsigned busy_watch_limit = 0;
busy_refresh_t busy_running[NUM_PC][$];
busy_end_t busy_ends[NUM_PC][$];
longint busy_refresh_index[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) busy_refresh_index[pc] = 0;
end

always @(posedge clk) begin
  busy_refresh_t kept    [$];
  busy_refresh_t running;
  longint        past;
  if (rst_n && busy_watch_limit != 0) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      kept.delete();
      foreach (busy_running[pc][i]) begin
        running = busy_running[pc][i];
        past = cycle - running.due;
        if (past < 0) begin
          if (past >= -BUSY_RAISE_LEAD && dev_busy[pc] !== 1'b1) running.late = 1'b1;
          kept.push_back(running);
        end else if (dev_busy[pc] !== 1'b1 || past >= busy_watch_limit) begin
          if (past != 0 || dev_busy[pc] === 1'b1) begin
            busy_ends[pc].push_back('{index: running.index, cycle: cycle, length: int'(past),
                                    timeout: dev_busy[pc] === 1'b1, late: running.late});
          end
        end else begin
          kept.push_back(running);
        end
      end
      busy_running[pc] = kept;
      if (phy_row_cmd[pc].op inside {ROW_REF, ROW_REFPB}) begin
        running.index = busy_refresh_index[pc];
        running.late = 1'b0;
        running.due = cycle + BUSY_DUE_OFFSET +
            longint'(phy_row_cmd[pc].op == ROW_REF ? TIMING_DEFAULT.trfc : TIMING_DEFAULT.trfcpb);
        busy_running[pc].push_back(running);
        busy_refresh_index[pc]++;
      end
    end
  end
end

// the counts of a lane's extended refreshes from the first given, with or without those whose
// busy was raised late
function automatic busy_counts_t busy_counts(int unsigned pc, int unsigned first, bit with_late);
  busy_counts_t counts;
  bit           timeout_at[longint];
  counts = '{default: 0};
  for (int i = first; i < busy_ends[pc].size(); i++) begin
    if (busy_ends[pc][i].late && !with_late) continue;
    counts.refreshes++;
    if (!timeout_at.exists(busy_ends[pc][i].cycle)) begin
      counts.extensions++;
      timeout_at[busy_ends[pc][i].cycle] = 1'b0;
    end
    if (busy_ends[pc][i].timeout && !timeout_at[busy_ends[pc][i].cycle]) begin
      counts.timeouts++;
      timeout_at[busy_ends[pc][i].cycle] = 1'b1;
    end
    if (busy_ends[pc][i].length > counts.longest) counts.longest = busy_ends[pc][i].length;
  end
  return counts;
endfunction

// One busy extension on a lane, attached to its next refresh: below the limit, at it or past
// it. The expected counts are derived from every refresh the wire extended, and the extension of
// the refresh it was attached to must be the one the device held. A refresh whose busy was
// raised late may count either way.
task automatic busy_round(int unsigned pc, int unsigned held, int unsigned base, int unsigned limit,
                          inout int unsigned expected_max);
  logic [31:0] stat1;
  logic [31:0] stat2;
  logic [31:0] after1;
  logic [31:0] after2;
  logic [31:0] status;
  longint refreshes;
  longint attached;
  longint start;
  int unsigned first_end;
  int unsigned overruns;
  int found;
  busy_counts_t strict;
  busy_counts_t lenient;
  busy_counts_t seen;
  bit timeout;
  timeout = held + 1 > base + limit;
  reg_read(ref_stat(pc, 1), stat1);
  reg_read(ref_stat(pc, 2), stat2);
  overruns  = device_busy_overruns(pc);
  refreshes = config_refresh_count[pc];
  attached  = busy_refresh_index[pc];
  first_end = busy_ends[pc].size();
  device_extend_busy(pc, held);
  start = cycle;
  while (config_refresh_count[pc] == refreshes && cycle - start < 40000) @(posedge clk);
  if (config_refresh_count[pc] == refreshes) begin
    test_fail($sformatf("busy: no refresh on pc%0d", pc));
    return;
  end
  wait_cycles(held + limit + 20);
  reg_read(ref_stat(pc, 1), after1);
  reg_read(ref_stat(pc, 2), after2);

  // the counts with and without the refreshes whose busy came late, and the pair the registers
  // match
  strict = busy_counts(pc, first_end, 1'b0);
  lenient = busy_counts(pc, first_end, 1'b1);
  seen = (after1[15:0] == stat1[15:0] + 16'(lenient.extensions) &&
          after2[15:0] == stat2[15:0] + 16'(lenient.timeouts)) ? lenient : strict;
  $display(
      "busy: pc%0d held %0d cycles at cycle %0d, %0d refreshes extended in %0d events with %0d timeouts (%0d, %0d and %0d counting those whose busy was raised late), REF_STAT1 %h to %h, REF_STAT2 %h to %h",
      pc, held, start, strict.refreshes, strict.extensions, strict.timeouts, lenient.refreshes,
      lenient.extensions, lenient.timeouts, stat1, after1, stat2, after2);

  // the monitor's rule, checked on the refresh the device extended
  found = -1;
  for (int i = first_end; i < busy_ends[pc].size(); i++) begin
    if (busy_ends[pc][i].index == attached) found = i;
  end
  if (found < 0) begin
    if (held + 1 > base)
      test_fail($sformatf("busy: pc%0d refresh held %0d cycles not extended", pc, held));
  end else if (busy_ends[pc][found].late || busy_ends[pc][found].timeout != timeout ||
               (!timeout && busy_ends[pc][found].length != held + 1 - base)) begin
    test_fail($sformatf(
              "busy: pc%0d refresh held %0d cycles seen extended by %0d, timeout %0b, late %0b",
              pc,
              held,
              busy_ends[pc][found].length,
              busy_ends[pc][found].timeout,
              busy_ends[pc][found].late
              ));
  end
  if (device_busy_overruns(pc) != overruns + 32'(timeout)) begin
    test_fail(
        $sformatf(
        "busy: device saw %0d overruns, expected %0d", device_busy_overruns(pc) - overruns, timeout
        ));
  end
  if (after1[15:0] != stat1[15:0] + 16'(seen.extensions)) begin
    test_fail($sformatf(
              "busy: pc%0d BUSY_EXT_COUNT went from %0d to %0d, %0d extensions expected",
              pc,
              stat1[15:0],
              after1[15:0],
              seen.extensions
              ));
  end
  if (after2[15:0] != stat2[15:0] + 16'(seen.timeouts)) begin
    test_fail($sformatf(
              "busy: pc%0d BUSY_TIMEOUT_COUNT went from %0d to %0d, %0d timeouts expected",
              pc,
              stat2[15:0],
              after2[15:0],
              seen.timeouts
              ));
  end

  // the longest extension, a timeout's counted up to the limit
  if (seen.longest > expected_max) expected_max = seen.longest;
  if (int'(after1[31:16]) > int'(expected_max) + 1 || int'(after1[31:16]) < int'(expected_max) - 1)
      begin
    test_fail($sformatf(
              "busy: pc%0d BUSY_EXT_MAX %0d, longest extension %0d", pc, after1[31:16], expected_max
              ));
  end

  // the interrupt of a timeout, then its clear
  reg_read(REG_IRQ_STATUS, status);
  if (status[2+pc] != (seen.timeouts != 0)) begin
    test_fail($sformatf(
              "busy: IRQ_STATUS %h after pc%0d busy of %0d cycles with %0d timeouts",
              status,
              pc,
              held,
              seen.timeouts
              ));
  end
  if (seen.timeouts != 0) begin
    @(negedge clk);
    if (irq !== 1'b1) test_fail("busy: irq_o low with BUSY_TIMEOUT set and enabled");
  end
  reg_write(REG_IRQ_STATUS, 32'h0000_000c);
  wait_cycles(2);
  @(negedge clk);
  if (irq !== 1'b0) test_fail("busy: irq_o high after BUSY_TIMEOUT was cleared");
endtask

task automatic test_busy(bit all_bank);
  int unsigned limit;
  int unsigned base;
  int unsigned expected_max[NUM_PC];
  int unsigned pc;
  int unsigned rounds;
  if (!$value$plusargs("BUSY_LIMIT=%d", limit)) limit = $urandom_range(80, 40);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  $display("busy: BUSY_LIMIT %0d, per-bank %0b", limit, !all_bank);
  reg_write(REG_REF_LIMIT, {16'(limit), 16'd400});
  g_dev[0].u_dev.set_busy_limit(limit);
  g_dev[1].u_dev.set_busy_limit(limit);
  reg_write(REG_IRQ_ENABLE, 32'h0000_000c);
  if (all_bank) set_all_bank_refresh();
  base = all_bank ? TIMING_DEFAULT.trfc : TIMING_DEFAULT.trfcpb;
  wait_init();
  busy_watch_limit = limit;
  expected_max = '{default: 0};
  u_axi.set_gaps(20, 20, 20, 10, 10);
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 6);
    begin
      // up to the limit, then exactly at it
      for (int short_by = 4; short_by >= 0; short_by--) begin
        for (int pc_index = 0; pc_index < NUM_PC; pc_index++) begin
          busy_round(pc_index, base + limit - short_by, base, limit, expected_max[pc_index]);
        end
      end
      for (int round = 0; round < rounds; round++) begin
        pc = $urandom_range(1);
        busy_round(pc, base + $urandom_range(limit - 2, 1), base, limit, expected_max[pc]);
      end
      for (int round = 0; round < 4; round++) begin
        pc = $urandom_range(1);
        busy_round(pc, base + limit + $urandom_range(60, 2), base, limit, expected_max[pc]);
      end
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
  busy_watch_limit = 0;
endtask

// interrupt status, enable, set and clear, and the one-cycle delay of irq_o
task automatic expect_irq_after_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                      logic now_level, logic next_level, string name);
  reg_write(addr, data);
  @(negedge clk);
  if (irq !== now_level) test_fail($sformatf("%s: irq_o %b in the cycle of the write", name, irq));
  @(negedge clk);
  if (irq !== next_level) test_fail($sformatf("%s: irq_o %b one cycle after the write", name, irq));
endtask

task automatic test_irq_regs();
  bit slverr;
  wait_init();
  config_irq_quiet = 1'b1;
  reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS at reset");
  reg_write(REG_IRQ_SET, 32'hffff_ffff);
  reg_expect(REG_IRQ_STATUS, 32'h0000_01ff, "IRQ_STATUS after setting every bit");
  reg_expect(REG_IRQ_SET, 32'h0, "IRQ_SET");
  reg_write(REG_IRQ_STATUS, 32'h0000_0005);
  reg_expect(REG_IRQ_STATUS, 32'h0000_01fa, "IRQ_STATUS after clearing bits 0 and 2");
  reg_write(REG_IRQ_STATUS, 32'h0000_0000);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_000f, slverr, 4'b1110);
  reg_expect(REG_IRQ_STATUS, 32'h0000_01fa, "IRQ_STATUS after a clear without lane 0");
  reg_write(REG_IRQ_ENABLE, 32'hffff_fe00);
  reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE with only reserved bits written");
  wait_cycles(4);
  config_irq_quiet = 1'b0;

  // enable and disable against a set status bit
  expect_irq_after_write(REG_IRQ_ENABLE, 32'h0000_0008, 1'b0, 1'b1, "enable bit 3");
  expect_irq_after_write(REG_IRQ_ENABLE, 32'h0000_0004, 1'b1, 1'b0, "enable bit 2 only");
  expect_irq_after_write(REG_IRQ_SET, 32'h0000_0004, 1'b0, 1'b1, "set bit 2");
  expect_irq_after_write(REG_IRQ_STATUS, 32'h0000_0008, 1'b1, 1'b1, "clear bit 3");
  expect_irq_after_write(REG_IRQ_STATUS, 32'h0000_0004, 1'b1, 1'b0, "clear bit 2");
  reg_expect(REG_IRQ_STATUS, 32'h0000_01f2, "IRQ_STATUS");
  expect_irq_after_write(REG_IRQ_ENABLE, 32'h0000_01ff, 1'b0, 1'b1, "enable all");
  reg_expect(REG_IRQ_ENABLE, 32'h0000_01ff, "IRQ_ENABLE with every bit written");
  expect_irq_after_write(REG_IRQ_STATUS, 32'hffff_ffff, 1'b1, 1'b0, "clear all");
  expect_irq_after_write(REG_IRQ_SET, 32'h0000_00e0, 1'b0, 1'b1, "set of the ECC bits");
  reg_expect(REG_IRQ_STATUS, 32'h0000_00e0, "IRQ_STATUS after a set of the ECC bits");
  expect_irq_after_write(REG_IRQ_STATUS, 32'h0000_00e0, 1'b1, 1'b0, "clear of the ECC bits");

  // a reset clears status and enable
  reg_write(REG_IRQ_SET, 32'h0000_0001);
  apply_reset(5);
  config_irq_quiet = 1'b1;
  reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
  test_smoke();
  wait_idle();
  config_irq_quiet = 1'b0;
endtask

// scheduler knobs at their extremes, changed between and during traffic
task automatic test_sched_extremes(bit batch_floor);
  logic [31:0] settings[$][3];
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 300;
  settings.push_back('{32'h0000_0000, 32'h0000_0000, 32'h0000_0000});
  settings.push_back('{32'h003f_7f7f, 32'h0000_0fff, 32'h83ff_03ff});
  settings.push_back('{32'h0001_7f01, 32'h0000_0001, 32'h8000_0000});
  settings.push_back('{32'h003f_007f, 32'h0000_0000, 32'h0000_03ff});
  settings.push_back('{32'h0000_0001, 32'h0000_0fff, 32'h03ff_0000});
  settings.push_back('{32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff});
  settings.shuffle();

  // keeps MIN_BATCH at 1 or more, so the other extremes run while a zero batch is open
  if (batch_floor) begin
    foreach (settings[i]) begin
      if (settings[i][0][21:16] == 6'd0) settings[i][0][16] = 1'b1;
    end
  end
  wait_init();
  u_axi.set_gaps(5, 5, 5, 10, 10);
  foreach (settings[i]) begin
    $display("sched: WM %h AGE %h PAGE %h at cycle %0d", settings[i][0], settings[i][1],
             settings[i][2], cycle);
    reg_write(REG_SCHED_WM, settings[i][0]);
    reg_write(REG_SCHED_AGE, settings[i][1]);
    reg_write(REG_SCHED_PAGE, settings[i][2]);
    reg_expect(REG_SCHED_WM, settings[i][0] & SCHED_WM_MASK, "SCHED_WM");
    reg_expect(REG_SCHED_AGE, settings[i][1] & SCHED_AGE_MASK, "SCHED_AGE");
    reg_expect(REG_SCHED_PAGE, settings[i][2] & SCHED_PAGE_MASK, "SCHED_PAGE");
    random_traffic(count, 32, 3, 6, $urandom_range(90, 10));
    wait_idle();
  end

  // changed while traffic runs
  config_traffic_on = 1'b1;
  fork
    background_traffic(50, 24);
    begin
      foreach (settings[i]) begin
        wait_cycles($urandom_range(3000, 500));
        reg_write(REG_SCHED_WM, settings[i][0]);
        reg_write(REG_SCHED_AGE, settings[i][1]);
        reg_write(REG_SCHED_PAGE, settings[i][2]);
      end
      wait_cycles(2000);
      config_traffic_on = 1'b0;
    end
  join
  wait_idle();
endtask

// one scheduler setting from +WM, +AGE and +PAGE, for reducing a failure
task automatic test_sched_setting();
  logic [31:0] wm;
  logic [31:0] age;
  logic [31:0] page;
  int unsigned write_pct;
  if (!$value$plusargs("WM=%h", wm)) wm = 32'h0008_0818;
  if (!$value$plusargs("AGE=%h", age)) age = 32'h0000_0200;
  if (!$value$plusargs("PAGE=%h", page)) page = 32'h8100_0008;
  if (!$value$plusargs("WRITE_PCT=%d", write_pct)) write_pct = 50;
  wait_init();
  reg_write(REG_SCHED_WM, wm);
  reg_write(REG_SCHED_AGE, age);
  reg_write(REG_SCHED_PAGE, page);
  u_axi.set_gaps(5, 5, 5, 10, 10);
  random_traffic(300, 32, 3, 6, write_pct);
  wait_idle();
endtask

task automatic run_config_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "timing_commit": fork begin test_random_start(); test_timing_commit(1'b0); end join
    "timing_commit_all_bank": fork begin test_random_start(); test_timing_commit(1'b1); end join
    "init_sequence": fork begin test_random_start(); test_init_sequence(TIMING_SLOW); end join
    "timing_wide": fork begin test_random_start(); test_init_sequence(TIMING_WIDE); end join
    "refresh_switch": fork begin test_random_start(); test_refresh_switch(); end join
    "refresh_limits": fork begin test_random_start(); test_refresh_limits(1'b0); end join
    "refresh_limits_per_bank": fork begin test_random_start(); test_refresh_limits(1'b1); end join
    "refresh_limit_phase": fork begin test_random_start(); test_refresh_limit_phase(); end join
    "refresh_urgent_traffic": fork begin test_random_start(); test_refresh_urgent_traffic(); end join
    "busy_all_bank": fork begin test_random_start(); test_busy(1'b1); end join
    "busy_per_bank": fork begin test_random_start(); test_busy(1'b0); end join
    "irq_regs": fork begin test_random_start(); test_irq_regs(); end join
    "sched_extremes": fork begin test_random_start(); test_sched_extremes(1'b0); end join
    "sched_extremes_batch": fork begin test_random_start(); test_sched_extremes(1'b1); end join
    "sched_setting": fork begin test_random_start(); test_sched_setting(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
