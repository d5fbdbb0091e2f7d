localparam logic [APB_ADDR_W-1:0] INIT_REG_STATUS = 12'h00c;
localparam logic [APB_ADDR_W-1:0] INIT_REG_REF_CTRL = 12'h0c0;
localparam logic [APB_ADDR_W-1:0] INIT_REG_CTRL = 12'h180;
localparam logic [APB_ADDR_W-1:0] INIT_REG_STEP0 = 12'h1c0;

localparam logic [31:0] INIT_ALL_BANK = 32'h0008_0800;
localparam longint INIT_DONE_TIMEOUT = 20000;
localparam int unsigned INIT_BUSY_PAST = 100;
localparam int unsigned INIT_REPORTS_MAX = 4;

typedef struct {
  longint cycle;
  row_op_e op;
  int unsigned bank;
  int unsigned row;
} init_record_t;

// command of a step on the pins and its least gap from the command before it
typedef struct {
  row_op_e op;
  longint  gap;
} init_expect_t;

// row commands of the sequence and the first host command, per lane
bit init_log_on = 1'b0;
init_record_t init_log[NUM_PC][$];
longint init_first_host[NUM_PC];

always @(posedge clk) begin
  if (init_log_on && rst_n) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_row_cmd[pc].op inside {ROW_PREA, ROW_MRS, ROW_REF, ROW_REFPB}) begin
        init_log[pc].push_back('{cycle, phy_row_cmd[pc].op, int'(phy_row_cmd[pc].bank),
                               int'(phy_row_cmd[pc].row)});
      end
      if (init_first_host[pc] < 0 && (phy_row_cmd[pc].op == ROW_ACT ||
                                       phy_col_cmd[pc].op != COL_NOP)) begin
        init_first_host[pc] = cycle;
      end
    end
  end
end

function automatic string init_op_name(row_op_e op);
  string name;
  name = op.name();
  return name.substr(4, name.len() - 1);
endfunction

function automatic void init_log_clear();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    init_log[pc].delete();
    init_first_host[pc] = -1;
  end
endfunction

task automatic init_poll_done(string name);
  logic [31:0] data;
  longint start;
  start = cycle;
  do reg_read(INIT_REG_STATUS, data); while (!data[0] && cycle - start < INIT_DONE_TIMEOUT);
  if (!data[0]) begin
    test_fail($sformatf(
              "%s: STATUS.INIT_DONE not set %0d cycles after training", name, INIT_DONE_TIMEOUT));
  end else begin
    $display("%s: INIT_DONE read at cycle %0d", name, cycle);
  end
endtask

// Only the order and each step's wait are fixed, and the timing rules may lengthen a wait, so
// each gap is checked as a lower bound.
function automatic void init_check_sequence(string name, init_expect_t steps[$],
                                            int unsigned mode_reg, int unsigned mode_value);
  init_record_t seen;
  longint last;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (init_log[pc].size() < steps.size()) begin
      test_fail($sformatf(
                "%s: pc%0d issued %0d of the %0d commands of the sequence",
                name,
                pc,
                init_log[pc].size(),
                steps.size()
                ));
      continue;
    end
    last = -1;
    foreach (steps[i]) begin
      seen = init_log[pc][i];
      $display("%s: pc%0d step %0d %s at cycle %0d", name, pc, i, init_op_name(seen.op),
               seen.cycle);
      if (seen.op != steps[i].op) begin
        test_fail($sformatf(
                  "%s: pc%0d command %0d of the sequence is %s at cycle %0d, expected %s",
                  name,
                  pc,
                  i,
                  init_op_name(
                      seen.op
                  ),
                  seen.cycle,
                  init_op_name(
                      steps[i].op
                  )
                  ));
        break;
      end
      if (seen.op == ROW_MRS && (seen.bank % 16 != mode_reg || seen.row % 256 != mode_value)) begin
        test_fail($sformatf(
                  "%s: pc%0d MRS at cycle %0d writes MR%0d = %0d, expected MR%0d = %0d",
                  name,
                  pc,
                  seen.cycle,
                  seen.bank % 16,
                  seen.row % 256,
                  mode_reg,
                  mode_value
                  ));
      end
      if (i > 0 && seen.cycle - last < steps[i].gap) begin
        test_fail($sformatf(
                  "%s: pc%0d %s at cycle %0d is %0d cycles after the %s of cycle %0d, the steps' waits need %0d",
                  name,
                  pc,
                  init_op_name(
                      seen.op
                  ),
                  seen.cycle,
                  seen.cycle - last,
                  init_op_name(
                      init_log[pc][i-1].op
                  ),
                  last,
                  steps[i].gap
                  ));
      end
      last = seen.cycle;
    end
    if (init_first_host[pc] < 0) begin
      test_fail($sformatf("%s: pc%0d served no host command after initialization", name, pc));
    end else if (init_first_host[pc] <= last) begin
      test_fail($sformatf(
                "%s: pc%0d host command at cycle %0d, before the last step at cycle %0d",
                name,
                pc,
                init_first_host[pc],
                last
                ));
    end
    if (device_mode_register(pc, mode_reg) !== 8'(mode_value)) begin
      test_fail($sformatf(
                "%s: pc%0d MR%0d holds %0d after initialization, expected %0d",
                name,
                pc,
                mode_reg,
                device_mode_register(
                    pc, mode_reg
                ),
                mode_value
                ));
    end
  end
endfunction

// one write and read per lane, queued before training so that they wait for initialization
function automatic void init_queue_access(ref logic [AXI_ADDR_W-1:0] lines[NUM_PC]);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    lines[pc] = line_addr(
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
    write_line(AXI_ID_W'(16'h70 + pc), lines[pc]);
  end
endfunction

task automatic init_run_sequence(string name, logic [31:0] words[$], init_expect_t steps[$]);
  logic [AXI_ADDR_W-1:0] lines[NUM_PC];
  force phy_init_done = 1'b0;
  wait_cycles(2);
  reg_expect(INIT_REG_STATUS, 32'h0, "STATUS before training");

  // program
  foreach (words[i]) reg_write(INIT_REG_STEP0 + APB_ADDR_W'(4 * i), words[i]);
  reg_write(INIT_REG_CTRL, 32'(words.size()));
  foreach (words[i]) begin
    reg_expect(INIT_REG_STEP0 + APB_ADDR_W'(4 * i), words[i], $sformatf("INIT_STEP%0d", i));
  end
  reg_expect(INIT_REG_CTRL, 32'(words.size()), "INIT_CTRL");
  init_queue_access(lines);

  // train and run
  init_log_clear();
  init_log_on = 1'b1;
  release phy_init_done;
  init_poll_done(name);
  wait_idle();
  for (int pc = 0; pc < NUM_PC; pc++) read_line(AXI_ID_W'(16'h80 + pc), lines[pc]);
  wait_idle();
  init_log_on = 1'b0;
  init_check_sequence(name, steps, 3, 7);
  reg_expect(INIT_REG_STATUS, 32'h1, "STATUS after initialization");
endtask

task automatic test_init_step_wait();
  logic [31:0] words[$];
  init_expect_t steps[$];

  // PREA wait 200, MRS MR3 = 7 wait 150, PREA, REF wait 300, PREA
  words = '{32'h1000_00c8, 32'h0307_0096, 32'h1000_0000, 32'h2000_012c, 32'h1000_0000};
  steps = '{'{ROW_PREA, 0}, '{ROW_MRS, 200}, '{ROW_PREA, 150}, '{ROW_REF, 0}, '{ROW_PREA, 300}};
  init_run_sequence("init_step_wait", words, steps);

  // the same with WAIT steps of 100 and 120 after the MRS and the REF
  apply_reset(5);
  words = '{
      32'h1000_00c8,
      32'h0307_0096,
      32'h3000_0064,
      32'h1000_0000,
      32'h2000_012c,
      32'h3000_0078,
      32'h1000_0000
  };
  steps = '{'{ROW_PREA, 0}, '{ROW_MRS, 200}, '{ROW_PREA, 250}, '{ROW_REF, 0}, '{ROW_PREA, 420}};
  init_run_sequence("init_step_wait with WAIT steps", words, steps);

  u_axi.set_gaps(10, 10, 10, 20, 20);
  random_traffic(100, 16, 4, 4, 50);
  wait_idle();
endtask

// Refreshes still running on each lane, from the pins and dev_busy_i. A refresh ends when its
// tRFC or tRFCpb has passed and busy is low, or BUSY_LIMIT cycles after that. Nothing here is
// cleared by rst_ni, because the device is not reset.
bit busy_watch_on = 1'b0;
longint busy_ref_start[NUM_PC];
longint busy_refpb_start[NUM_PC][NUM_BANKS];
int unsigned busy_reports[NUM_PC];
longint busy_limit_cycles = REFRESH_DEFAULT.busy_limit;

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    busy_ref_start[pc] = -1;
    busy_reports[pc]   = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) busy_refpb_start[pc][bank] = -1;
  end
end

function automatic bit busy_ended(int unsigned pc, longint start, longint base);
  if (start < 0) return 1'b1;
  if (cycle < start + base) return 1'b0;
  return !dev_busy[pc] || cycle >= start + base + busy_limit_cycles;
endfunction

function automatic void busy_violation(int unsigned pc, string command, string refresh,
                                       longint start);
  busy_reports[pc]++;
  if (busy_reports[pc] > INIT_REPORTS_MAX) return;
  test_fail($sformatf(
            "reset_busy: pc%0d %s at cycle %0d, %0d cycles after the %s of cycle %0d, which still runs (dev_busy_i %0b)",
            pc,
            command,
            cycle,
            cycle - start,
            refresh,
            start,
            dev_busy[pc]
            ));
endfunction

always @(posedge clk) begin
  row_cmd_t row;
  col_cmd_t col;
  string    name;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (busy_ended(pc, busy_ref_start[pc], TIMING_DEFAULT.trfc)) busy_ref_start[pc] = -1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (busy_ended(pc, busy_refpb_start[pc][bank], TIMING_DEFAULT.trfcpb)) begin
        busy_refpb_start[pc][bank] = -1;
      end
    end
    row = phy_row_cmd[pc];
    col = phy_col_cmd[pc];
    if (!busy_watch_on) continue;

    // PDX and SRX outside their low-power state are ignored by the device
    name = init_op_name(row.op);
    if (busy_ref_start[pc] >= 0) begin
      if (!(row.op inside {ROW_NOP, ROW_PDE, ROW_SRE, ROW_PDX, ROW_SRX})) begin
        busy_violation(pc, name, "REF", busy_ref_start[pc]);
      end
      if (col.op != COL_NOP) busy_violation(pc, col.op.name(), "REF", busy_ref_start[pc]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (busy_refpb_start[pc][bank] < 0) continue;
      if (row.op inside {ROW_REF, ROW_MRS} ||
          (row.op inside {ROW_ACT, ROW_REFPB} && int'(row.bank) == bank)) begin
        busy_violation(pc, $sformatf("%s bank %0d", name, row.bank), $sformatf(
                       "REFpb of bank %0d", bank), busy_refpb_start[pc][bank]);
      end
    end

    if (row.op == ROW_REF) busy_ref_start[pc] = cycle;
    if (row.op == ROW_REFPB && int'(row.bank) < NUM_BANKS) busy_refpb_start[pc][row.bank] = cycle;
  end
end

// refresh commands of one kind seen on a lane
longint busy_refresh_seen[NUM_PC];
longint busy_refresh_cycle[NUM_PC];
row_op_e busy_refresh_op = ROW_REF;

initial for (int pc = 0; pc < NUM_PC; pc++) busy_refresh_seen[pc] = 0;

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (phy_row_cmd[pc].op == busy_refresh_op) begin
      busy_refresh_seen[pc]  <= busy_refresh_seen[pc] + 1;
      busy_refresh_cycle[pc] <= cycle;
    end
  end
end

task automatic busy_wait_refresh(string name, longint timeout);
  longint start;
  longint seen;
  start = cycle;
  seen  = busy_refresh_seen[0];
  while (busy_refresh_seen[0] == seen && cycle - start < timeout) @(posedge clk);
  if (busy_refresh_seen[0] == seen) begin
    test_fail($sformatf(
              "%s: no %s on pc0 in %0d cycles", name, init_op_name(busy_refresh_op), timeout));
  end
endtask

task automatic busy_reset_round(bit per_bank, int unsigned offset);
  string name;
  logic [AXI_ADDR_W-1:0] first_line;
  logic [AXI_ADDR_W-1:0] written;
  longint refresh_cycle;
  longint release_cycle;
  longint ar_cycle;
  longint first_ref;
  bit busy_at_reset;
  name = $sformatf("reset_busy %s offset %0d", per_bank ? "REFpb" : "REF", offset);
  if (!per_bank) reg_write(INIT_REG_REF_CTRL, INIT_ALL_BANK);
  wait_idle();

  // In per-bank mode only the chosen REFpb is held, because busy on every REFpb would outlast
  // the per-bank interval. The lanes are armed right after a REFpb, so the next one takes it.
  busy_refresh_op = per_bank ? ROW_REFPB : ROW_REF;
  if (per_bank) begin
    busy_wait_refresh(name, 4 * TIMING_DEFAULT.trefi);
    @(negedge clk);
    device_extend_busy(0, TIMING_DEFAULT.trfcpb + INIT_BUSY_PAST);
    device_extend_busy(1, TIMING_DEFAULT.trfcpb + INIT_BUSY_PAST);
  end
  busy_wait_refresh(name, 4 * TIMING_DEFAULT.trefi);
  refresh_cycle = busy_refresh_cycle[0];

  // reset a few cycles long at the offset, with training kept
  force phy_init_done = 1'b1;
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_cycles(offset);
  #($urandom_range(2000) * 1ps);
  busy_at_reset = dev_busy[0];
  rst_n = 1'b0;
  wait_cycles(2);
  first_line = random_line();
  written = random_line();
  u_axi.push_ar(make_cmd(16'h55, first_line, 0, 6, AXI_BURST_INCR));
  write_line(16'h66, written);
  wait_cycles(2);
  rst_n <= 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  $display("%s: %s at cycle %0d, reset released at cycle %0d, dev_busy_i %b", name, init_op_name(
           busy_refresh_op), refresh_cycle, release_cycle, dev_busy);
  if (offset < (per_bank ? TIMING_DEFAULT.trfcpb : TIMING_DEFAULT.trfc) + INIT_BUSY_PAST &&
      !busy_at_reset) begin
    test_fail($sformatf("%s: dev_busy_i of pc0 low at the reset, so the case was not run", name));
  end

  // the request presented in the first cycle is taken in it
  while (!(arvalid && arready) && cycle - release_cycle < 100) @(posedge clk);
  ar_cycle = cycle;
  if (ar_cycle - release_cycle > 1) begin
    test_fail($sformatf(
              "%s: AR presented in the first cycle after reset waited %0d cycles",
              name,
              ar_cycle - release_cycle - 1
              ));
  end
  busy_refresh_op = ROW_REF;
  first_ref = busy_refresh_seen[0];
  init_poll_done(name);
  release phy_init_done;
  if (busy_refresh_seen[0] == first_ref) test_fail($sformatf("%s: no REF in initialization", name));
  else $display("%s: first REF after the reset at cycle %0d", name, busy_refresh_cycle[0]);

  wait_idle();
  read_line(16'h77, written);
  u_axi.set_gaps(10, 10, 10, 20, 20);
  random_traffic(40, 16, 4, 2, 50);
  wait_idle();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (busy_reports[pc] > INIT_REPORTS_MAX) begin
      test_fail($sformatf(
                "%s: pc%0d %0d commands in all while a refresh ran", name, pc, busy_reports[pc]));
    end
    busy_reports[pc] = 0;
  end
endtask

task automatic test_reset_busy_refresh();
  int unsigned per_bank;
  int unsigned offsets  [$];
  if (!$value$plusargs("PER_BANK=%d", per_bank)) per_bank = 0;
  offsets = per_bank ? '{2, 20, 45, 90, 150} : '{3, 30, 75, 120, 190};

  // every REF, also those of initialization, keeps busy 100 cycles past tRFC
  g_dev[0].u_dev.hold_busy_past(INIT_BUSY_PAST, 0);
  g_dev[1].u_dev.hold_busy_past(INIT_BUSY_PAST, 0);
  wait_init();
  busy_watch_on = 1'b1;
  foreach (offsets[i]) busy_reset_round(per_bank != 0, offsets[i]);
  busy_watch_on = 1'b0;
  g_dev[0].u_dev.hold_busy_past(0, 0);
  g_dev[1].u_dev.hold_busy_past(0, 0);
endtask

task automatic run_init_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "init_step_wait": fork begin test_random_start(); test_init_step_wait(); end join
    "reset_busy_refresh": fork begin test_random_start(); test_reset_busy_refresh(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
