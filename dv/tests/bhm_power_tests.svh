localparam logic [APB_ADDR_W-1:0] REG_PWR_CTRL = 12'h2c0;
localparam logic [APB_ADDR_W-1:0] REG_PWR_PD_IDLE = 12'h2c4;
localparam logic [APB_ADDR_W-1:0] REG_PWR_SR_IDLE = 12'h2c8;
localparam logic [APB_ADDR_W-1:0] REG_PWR_STATE = 12'h2cc;
localparam logic [APB_ADDR_W-1:0] REG_UPD_WINDOW = 12'h300;
localparam logic [APB_ADDR_W-1:0] REG_UPD_INTERVAL = 12'h304;
localparam logic [APB_ADDR_W-1:0] REG_UPD_OVERRUN = 12'h308;
localparam int unsigned IRQ_UPD_OVERRUN = 8;

// allowance for the drain before a controller update, averaged over the run
localparam longint CTL_GAP_SLACK = 50;

// last request accepted on AW, W or AR, the start of every idle period
longint power_last_request = 0;

always @(posedge clk) begin
  if ((awvalid && awready) || (wvalid && wready) || (arvalid && arready)) begin
    power_last_request <= cycle;
  end
end

// commands other than NOP while both devices sit in self-refresh
longint power_sr_commands = 0;

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (rst_n && dev_self_refresh(
            pc
        ) && (phy_col_cmd[pc].op != COL_NOP ||
              !(phy_row_cmd[pc].op inside {ROW_NOP, ROW_SRE, ROW_SRX, ROW_PDX}))) begin
      power_sr_commands <= power_sr_commands + 1;
    end
  end
end

function automatic bit dev_power_down(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.in_power_down() : g_dev[1].u_dev.in_power_down();
endfunction

function automatic bit dev_self_refresh(int unsigned pc);
  return (pc == 0) ? g_dev[0].u_dev.in_self_refresh() : g_dev[1].u_dev.in_self_refresh();
endfunction

// Refreshes of the idle step of test_power_down. Each must follow a PDE and a PDX on its lane
// since the lane's last refresh or the start of the step.
localparam int unsigned PD_STEP_SLACK = 16;

bit power_step_on = 1'b0;
int unsigned power_step_phase[NUM_PC];
longint power_step_refs[NUM_PC][$];

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (rst_n && power_step_on) begin
      case (phy_row_cmd[pc].op)
        ROW_PDE: if (power_step_phase[pc] == 0) power_step_phase[pc] = 1;
        ROW_PDX: if (power_step_phase[pc] == 1) power_step_phase[pc] = 2;
        ROW_REF, ROW_REFPB: begin
          if (power_step_phase[pc] != 2) begin
            test_fail(
                $sformatf(
                "power_down: pc%0d refresh at cycle %0d without a wake from power-down", pc, cycle
                ));
          end
          power_step_refs[pc].push_back(cycle);
          power_step_phase[pc] = 0;
        end
        default: ;
      endcase
    end
  end
end

task automatic power_setup(bit pd_enable, bit sr_enable, int unsigned pd_idle,
                           int unsigned sr_idle);
  reg_write(REG_PWR_PD_IDLE, 32'(pd_idle));
  reg_write(REG_PWR_SR_IDLE, 32'(sr_idle));
  reg_write(REG_PWR_CTRL, {30'b0, sr_enable, pd_enable});
  reg_expect(REG_PWR_PD_IDLE, 32'(pd_idle), "PWR_PD_IDLE");
  reg_expect(REG_PWR_SR_IDLE, 32'(sr_idle), "PWR_SR_IDLE");
  reg_expect(REG_PWR_CTRL, {30'b0, sr_enable, pd_enable}, "PWR_CTRL");
endtask

// both lanes issue an entry command of the kind after the last request, within the timeout
task automatic wait_power_entry(bit self_refresh, longint timeout, output bit entered);
  longint start;
  start   = cycle;
  entered = 1'b0;
  while (!entered && cycle - start < timeout) begin
    entered = 1'b1;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if ((self_refresh ? last_sre[pc] : last_pde[pc]) <= power_last_request) entered = 1'b0;
    end
    if (!entered) @(posedge clk);
  end
  if (!entered) begin
    test_fail($sformatf(
              "no %s on both pseudo channels within %0d cycles of idle",
              self_refresh ? "SRE" : "PDE",
              timeout
              ));
  end
endtask

// the entry came no earlier than the programmed idle time after the last request
task automatic check_entry_idle(string what, longint idle);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("%s: pc%0d entered at cycle %0d, %0d cycles after the last request", what, pc,
             last_power_entry[pc], last_power_entry[pc] - power_last_request);
    if (last_power_entry[pc] - power_last_request < idle) begin
      test_fail($sformatf(
                "%s: pc%0d entered %0d cycles after the last request, idle time %0d",
                what,
                pc,
                last_power_entry[pc] - power_last_request,
                idle
                ));
    end
  end
endtask

task automatic expect_power_state(logic [1:0] state, string what);
  logic [31:0] data;
  reg_read(REG_PWR_STATE, data);
  if (data !== {30'b0, state}) begin
    test_fail($sformatf("%s: PWR_STATE reads %h, expected %0d", what, data, state));
  end
endtask

// Without pull-in an idle channel owes its first REF of the step within tREFI, and the next
// ones every tREFI. Each is issued once owed and no later than the wake allows: PDX, tXP, a
// PREA for rows left open, and tRP.
function automatic void check_step_refreshes(int unsigned pc, longint start);
  longint slack;
  longint gap;
  longint last;
  slack = longint'(TIMING_DEFAULT.txp + TIMING_DEFAULT.trp + PD_STEP_SLACK);
  if (power_step_refs[pc].size() < 2) begin
    test_fail($sformatf(
              "power_down: pc%0d issued %0d refreshes in %0d idle cycles, at least 2 fall due",
              pc,
              power_step_refs[pc].size(),
              cycle - start
              ));
    return;
  end
  if (power_step_refs[pc][0] - start > longint'(TIMING_DEFAULT.trefi) + slack) begin
    test_fail($sformatf(
              "power_down: pc%0d first refresh %0d cycles into the idle step, tREFI %0d",
              pc,
              power_step_refs[pc][0] - start,
              TIMING_DEFAULT.trefi
              ));
  end
  last = power_step_refs[pc][0];
  for (int i = 1; i < power_step_refs[pc].size(); i++) begin
    gap = power_step_refs[pc][i] - last;
    $display("power_down: pc%0d refresh at cycle %0d, %0d cycles after the last", pc,
             power_step_refs[pc][i], gap);
    if (gap < longint'(TIMING_DEFAULT.trefi) - slack || gap > longint'(TIMING_DEFAULT.trefi) + slack)
    begin
      test_fail($sformatf(
                "power_down: pc%0d refreshes %0d cycles apart in power-down, tREFI %0d",
                pc,
                gap,
                TIMING_DEFAULT.trefi
                ));
    end
    last = power_step_refs[pc][i];
  end
  if (cycle - last > longint'(TIMING_DEFAULT.trefi) + slack) begin
    test_fail($sformatf(
              "power_down: pc%0d no refresh in the last %0d idle cycles, tREFI %0d",
              pc,
              cycle - last,
              TIMING_DEFAULT.trefi
              ));
  end
endfunction

// power-down on the idle timer, woken by traffic and by due refreshes
task automatic test_power_down();
  int unsigned idle;
  longint pdx_before[NUM_PC];
  longint refreshes[NUM_PC];
  longint start;
  logic [31:0] state;
  bit entered;
  bit asleep[NUM_PC];
  int unsigned rounds;
  if (!$value$plusargs("PD_IDLE=%d", idle)) idle = $urandom_range(300, 20);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  $display("power_down: PWR_PD_IDLE %0d", idle);

  // a scaled retention, so refreshes missed in power-down show up as lost rows
  set_device_scale(256);
  set_all_bank_refresh();
  power_setup(1'b1, 1'b0, idle, 32'd400000);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  for (int round = 0; round < int'(rounds); round++) begin
    replay_traffic(150, 4, 50);
    wait_idle();
    wait_power_entry(1'b0, longint'(idle) + 2 * longint'(TIMING_DEFAULT.trefi) + 2000, entered);
    if (!entered) break;
    check_entry_idle("power_down", idle);
    // a lane that leaves power-down during the read makes the value meaningless
    for (int pc = 0; pc < NUM_PC; pc++) pdx_before[pc] = pdx_count[pc];
    reg_read(REG_PWR_STATE, state);
    if (pdx_count[0] == pdx_before[0] && pdx_count[1] == pdx_before[1] && state !== 32'd1) begin
      test_fail($sformatf("power_down: PWR_STATE reads %h in power-down", state));
    end

    // Idle across due refreshes, which wake the channel and let it sleep again. Pull-in is
    // off for the step, so that a refresh falls due every tREFI in power-down.
    reg_write(REG_REF_CTRL, 32'h0000_0800);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      refreshes[pc] = config_refresh_count[pc];
      power_step_refs[pc].delete();
      power_step_phase[pc] = dev_power_down(pc) ? 1 : 0;
    end
    power_step_on = 1'b1;
    start = cycle;
    wait_cycles($urandom_range(4 * TIMING_DEFAULT.trefi, 2 * TIMING_DEFAULT.trefi + 100));
    power_step_on = 1'b0;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      $display("power_down: pc%0d %0d refreshes, %0d PDE and %0d PDX in %0d idle cycles", pc,
               config_refresh_count[pc] - refreshes[pc], pde_count[pc], pdx_count[pc],
               cycle - start);
      check_step_refreshes(pc, start);
    end
    set_all_bank_refresh();

    // traffic wakes it. A lane can be back in power-down by the time the last R beat leaves,
    // because its own commands may end more than PWR_PD_IDLE cycles earlier, so the exit is
    // counted rather than the state read at the end.
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pdx_before[pc] = pdx_count[pc];
      asleep[pc] = dev_power_down(pc);
    end
    replay_traffic(60, 4, 50);
    wait_idle();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (asleep[pc] && pdx_count[pc] == pdx_before[pc]) begin
        test_fail($sformatf("power_down: pc%0d still in power-down after traffic", pc));
      end
    end
  end

  // disabled, it stays awake
  reg_write(REG_PWR_CTRL, 32'h0);
  wait_idle();
  start = cycle;
  for (int pc = 0; pc < NUM_PC; pc++) pdx_before[pc] = pde_count[pc];
  wait_cycles(4 * idle + 200);
  if (pde_count[0] != pdx_before[0] || pde_count[1] != pdx_before[1]) begin
    test_fail("power_down: PDE issued with PWR_CTRL.PD_ENABLE clear");
  end
  read_back_pages();
endtask

// self-refresh on the longer idle timer: no command reaches the lanes, and traffic wakes them
task automatic test_self_refresh();
  int unsigned sr_idle;
  int unsigned pd_idle;
  longint srx_before[NUM_PC];
  longint refreshes[NUM_PC];
  longint sr_commands;
  longint start;
  bit entered;
  int unsigned rounds;
  if (!$value$plusargs("SR_IDLE=%d", sr_idle)) sr_idle = $urandom_range(1200, 300);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  pd_idle = $urandom_range(100, 16);
  $display("self_refresh: PWR_PD_IDLE %0d, PWR_SR_IDLE %0d", pd_idle, sr_idle);
  set_device_scale(256);
  set_all_bank_refresh();
  power_setup(1'b1, 1'b1, pd_idle, sr_idle);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  for (int round = 0; round < int'(rounds); round++) begin
    replay_traffic(150, 4, 50);
    wait_idle();
    wait_power_entry(1'b1, longint'(sr_idle) + 4 * longint'(TIMING_DEFAULT.trefi) + 2000, entered);
    if (!entered) break;
    check_entry_idle("self_refresh", sr_idle);
    @(negedge clk);
    if (dev_self_refresh(0) && dev_self_refresh(1)) expect_power_state(2'd2, "self_refresh");
    else test_fail("self_refresh: SRE on the pins but a device is not in self-refresh");

    // no refresh and no other command while the device refreshes itself
    for (int pc = 0; pc < NUM_PC; pc++) refreshes[pc] = config_refresh_count[pc];
    sr_commands = power_sr_commands;
    start = cycle;
    wait_cycles($urandom_range(5 * TIMING_DEFAULT.trefi, 2 * TIMING_DEFAULT.trefi));
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (!dev_self_refresh(pc)) begin
        test_fail($sformatf("self_refresh: pc%0d left self-refresh with no request", pc));
      end
      if (config_refresh_count[pc] != refreshes[pc]) begin
        test_fail($sformatf(
                  "self_refresh: pc%0d issued %0d refreshes in self-refresh",
                  pc,
                  config_refresh_count[pc] - refreshes[pc]
                  ));
      end
    end
    if (power_sr_commands != sr_commands) begin
      test_fail($sformatf(
                "self_refresh: %0d commands other than SRX in self-refresh",
                power_sr_commands - sr_commands
                ));
    end

    // traffic wakes it; refresh after the exit is left to the retention check
    for (int pc = 0; pc < NUM_PC; pc++) srx_before[pc] = srx_count[pc];
    replay_traffic(60, 4, 50);
    wait_idle();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (srx_count[pc] == srx_before[pc]) begin
        test_fail($sformatf("self_refresh: no SRX on pc%0d for the traffic", pc));
      end
    end
    reg_write(REG_PWR_CTRL, 32'h0);
    wait_cycles(2 * TIMING_DEFAULT.trefi + 200);
    expect_power_state(2'd0, "self_refresh after the exit");
    reg_write(REG_PWR_CTRL, 32'h3);
  end
  read_back_pages();
endtask

// reset with the channel in a low-power state it entered itself, and an access right after
task automatic test_power_reset();
  bit self_refresh;
  bit entered;
  int unsigned flag;
  int unsigned rounds;
  if (!$value$plusargs("SR=%d", flag)) flag = 1;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  self_refresh = flag[0];
  set_all_bank_refresh();
  power_setup(1'b1, self_refresh, 32, 400);
  wait_init();
  for (int round = 0; round < int'(rounds); round++) begin
    u_axi.set_gaps(10, 10, 10, 10, 10);
    replay_traffic(100, 4, 50);
    wait_idle();
    wait_power_entry(self_refresh, 6000, entered);
    wait_cycles($urandom_range(50, 5));
    $display("power_reset: reset at cycle %0d, pc0 %s, pc1 %s", cycle, dev_self_refresh(0
             ) ? "self-refresh" : dev_power_down(0) ? "power-down" : "active", dev_self_refresh(1
             ) ? "self-refresh" : dev_power_down(1) ? "power-down" : "active");
    if (entered && !(self_refresh ? dev_self_refresh(
            0
        ) && dev_self_refresh(
            1
        ) : dev_power_down(
            0
        ) && dev_power_down(
            1
        ))) begin
      test_fail("power_reset: devices not in the low-power state at the reset");
    end
    reset_and_first_access($urandom_range(10, 2));
    replay_pages.delete();
    u_axi.set_gaps(10, 10, 10, 10, 10);
    replay_traffic(100, 4, 50);
    read_back_pages();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (dev_self_refresh(pc) || dev_power_down(pc)) begin
        test_fail($sformatf("power_reset: pc%0d still in a low-power state after reset", pc));
      end
    end
    set_all_bank_refresh();
    power_setup(1'b1, self_refresh, 32, 400);
  end
endtask

// a parity error on a power command, replayed as it was
task automatic test_power_parity();
  string kind;
  int unsigned pc;
  bit self_refresh;
  bit hit;
  bit done;
  parity_counts_t baseline;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("KIND=%s", kind)) kind = "PDE";
  self_refresh = kind inside {"SRE", "SRX"};
  pc = $urandom_range(NUM_PC - 1);
  $display("power_parity: error on %s of pc%0d", kind, pc);
  set_all_bank_refresh();
  power_setup(1'b1, self_refresh, 40, 600);
  replay_setup($urandom_range(PAR_LAT_MAX, 1));
  replay_traffic(100, 4, 50);
  wait_idle();
  read_parity_counts(baseline);
  dev_inject_on(pc, kind);
  done = 1'b0;
  fork
    while (!done) begin
      wait_cycles($urandom_range(3000, 200));
      replay_traffic(20, 4, 50);
    end
    begin
      wait_injected(pc, 1, kind, hit);
      if (hit) wait_recovered(pc, baseline.clears[pc]);
      done = 1'b1;
    end
  join
  reg_write(REG_PWR_CTRL, 32'h0);
  replay_traffic(100, 4, 50);
  read_back_pages();
  check_parity_counts("power_parity", baseline, pc, 32'(hit), 32'(hit), 32'(hit));
endtask

// a PHY update with refreshes owed: every owed refresh is issued before the acknowledgement
task automatic test_upd_owed();
  int unsigned held;
  logic [31:0] stat;
  int unsigned owed_before[NUM_PC];
  int unsigned owed_at_ack[NUM_PC];
  longint refreshes[NUM_PC];
  longint waited;
  longint window;
  longint start;
  logic [31:0] overruns_before;
  logic [31:0] overruns_after;
  bit owed_any;
  bit slverr;
  held = $urandom_range(6000, 4000);

  // no pull-in, so the idle channel cannot refresh ahead of the busy refresh
  reg_write(REG_REF_CTRL, 32'h0000_0800);
  reg_write(REG_REF_LIMIT, {16'd8000, 16'd400});
  g_dev[0].u_dev.set_busy_limit(8000);
  g_dev[1].u_dev.set_busy_limit(8000);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  replay_traffic(100, 4, 50);
  wait_idle();
  reg_read(REG_UPD_OVERRUN, overruns_before);

  // a refresh held busy lets the owed count grow on both lanes
  for (int pc = 0; pc < NUM_PC; pc++) refreshes[pc] = config_refresh_count[pc];
  device_extend_busy(0, held);
  device_extend_busy(1, held);
  start = cycle;
  while ((config_refresh_count[0] == refreshes[0] || config_refresh_count[1] == refreshes[1]) &&
         cycle - start < 4 * TIMING_DEFAULT.trefi) begin
    @(posedge clk);
  end
  wait_cycles(held - 600);
  owed_any = 1'b0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    reg_read(ref_stat(pc, 0), stat);
    owed_before[pc] = stat[4:0];
    refreshes[pc]   = config_refresh_count[pc];
    if (owed_before[pc] != 0) owed_any = 1'b1;
  end
  $display("upd_owed: busy held %0d cycles, %0d and %0d refreshes owed at the request", held,
           owed_before[0], owed_before[1]);
  if (!owed_any)
    test_fail("upd_owed: no refresh owed before the request, the case was not reached");

  // acknowledgement bound: the rest of the busy refresh, the owed ones, and the drain
  tb_upd_ack_bound = 600 + 64 + longint'(owed_before[0] + owed_before[1] + 2) *
      longint'(TIMING_DEFAULT.trfc + TIMING_DEFAULT.trp);
  fork
    phy_update(300, waited, window);
    begin
      @(posedge clk);
      while (!phy_upd_ack && phy_upd_req) @(posedge clk);
      if (phy_upd_ack) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          u_apb.read(ref_stat(pc, 0), stat, slverr, pc == 0);
          owed_at_ack[pc] = stat[4:0];
        end
      end
    end
  join
  $display(
      "upd_owed: acknowledged after %0d cycles, window %0d cycles, refreshes issued %0d and %0d, owed at the acknowledgement %0d and %0d",
      waited, window, config_refresh_count[0] - refreshes[0],
      config_refresh_count[1] - refreshes[1], owed_at_ack[0], owed_at_ack[1]);
  if (window != 0) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (owed_at_ack[pc] != 0) begin
        test_fail($sformatf(
                  "upd_owed: pc%0d owes %0d refreshes in the update window", pc, owed_at_ack[pc]));
      end
      if (config_refresh_count[pc] - refreshes[pc] < longint'(owed_before[pc])) begin
        test_fail($sformatf(
                  "upd_owed: pc%0d issued %0d refreshes before the window, %0d were owed",
                  pc,
                  config_refresh_count[pc] - refreshes[pc],
                  owed_before[pc]
                  ));
      end
    end
  end
  reg_read(REG_UPD_OVERRUN, overruns_after);
  if (overruns_after != overruns_before) test_fail("upd_owed: overrun counted for a short window");
  replay_traffic(200, 4, 50);
  read_back_pages();
endtask

// a PHY update held past UPD_WINDOW.MAX: the window closes, is counted, interrupts, and traffic runs
task automatic test_upd_overrun();
  int unsigned max;
  int unsigned rounds;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  longint start;
  longint waited;
  longint window;
  longint overruns;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  max = $urandom_range(300, 60);
  $display("upd_overrun: UPD_WINDOW.MAX %0d", max);
  reg_write(REG_UPD_WINDOW, 32'(max));
  reg_expect(REG_UPD_WINDOW, 32'(max), "UPD_WINDOW");
  tb_upd_max = max;
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_UPD_OVERRUN);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  for (int round = 0; round < rounds; round++) begin
    replay_traffic(60, 4, 50);
    reg_read(REG_UPD_OVERRUN, count_before);
    overruns = upd_ack_overruns;

    // held past the maximum, then kept high while traffic must still complete
    phy_upd_req <= 1'b1;
    start = cycle;
    while (!phy_upd_ack && cycle - start < tb_upd_ack_bound) @(posedge clk);
    if (!phy_upd_ack) begin
      phy_upd_req <= 1'b0;
      test_fail("upd_overrun: no acknowledgement");
      break;
    end
    start = cycle;
    while (phy_upd_ack && cycle - start < 2 * max + 100) @(posedge clk);
    $display("upd_overrun: acknowledgement held %0d cycles", cycle - start);
    replay_traffic(20, 2, 50);
    wait_idle(longint'(20 * max) + 20000);
    phy_upd_req <= 1'b0;
    wait_cycles(4);
    reg_read(REG_UPD_OVERRUN, count_after);
    if (count_after[15:0] != count_before[15:0] + 16'(upd_ack_overruns - overruns) ||
        upd_ack_overruns == overruns) begin
      test_fail($sformatf(
                "upd_overrun: UPD_OVERRUN went from %0d to %0d for %0d overruns seen",
                count_before[15:0],
                count_after[15:0],
                upd_ack_overruns - overruns
                ));
    end
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_UPD_OVERRUN]) test_fail($sformatf("upd_overrun: IRQ_STATUS %h", status));
    @(negedge clk);
    if (irq !== 1'b1) test_fail("upd_overrun: irq_o low with UPD_OVERRUN set and enabled");
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_UPD_OVERRUN);
    wait_cycles(2);
    @(negedge clk);
    if (irq !== 1'b0) test_fail("upd_overrun: irq_o high after UPD_OVERRUN was cleared");

    // a window inside the maximum is not an overrun
    reg_read(REG_UPD_OVERRUN, count_before);
    phy_update(max / 2, waited, window);
    reg_read(REG_UPD_OVERRUN, count_after);
    if (window == 0) test_fail("upd_overrun: a short request was not acknowledged");
    if (count_after != count_before) test_fail("upd_overrun: a short window counted as overrun");
  end
  read_back_pages();
endtask

// controller updates every UPD_INTERVAL cycles, answered, then unanswered, then disabled
task automatic test_upd_ctl();
  int unsigned interval;
  int unsigned max;
  longint start;
  longint windows;
  longint overruns;
  longint gap;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  int unsigned intervals;
  if (!$value$plusargs("INTERVALS=%d", intervals)) intervals = 10;
  interval = $urandom_range(3000, 1200);
  max = $urandom_range(400, 150);
  ctl_ack_delay = $urandom_range(10, 1);
  ctl_ack_hold = $urandom_range(max / 2, 2);
  $display("upd_ctl: UPD_INTERVAL %0d, UPD_WINDOW.MAX %0d, acknowledgement after %0d held %0d",
           interval, max, ctl_ack_delay, ctl_ack_hold);
  reg_write(REG_UPD_WINDOW, 32'(max));
  tb_upd_max = max;
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  reg_write(REG_UPD_INTERVAL, 32'(interval));
  reg_expect(REG_UPD_INTERVAL, 32'(interval), "UPD_INTERVAL");

  // answered, under traffic
  ctl_req_rises.delete();
  start = cycle;
  while (cycle - start < intervals * interval) begin
    replay_traffic(20, 4, 50);
    wait_cycles($urandom_range(200));
  end
  wait_idle();
  windows = ctl_req_rises.size();
  $display("upd_ctl: %0d controller updates in %0d cycles", windows, cycle - start);
  if (windows < 5 || windows > (cycle - start) / interval + 1) begin
    test_fail($sformatf(
              "upd_ctl: %0d controller updates in %0d cycles at an interval of %0d",
              windows,
              cycle - start,
              interval
              ));
  end
  // the drain before each request varies, so single gaps scatter around the interval
  for (int i = 1; i < ctl_req_rises.size(); i++) begin
    gap = ctl_req_rises[i] - ctl_req_rises[i-1];
    if (gap < longint'(interval / 2) || gap > longint'(interval + max) + tb_upd_ack_bound) begin
      test_fail($sformatf(
                "upd_ctl: controller updates %0d cycles apart at cycle %0d", gap, ctl_req_rises[i]
                ));
    end
  end
  if (ctl_req_rises.size() > 1) begin
    gap = (ctl_req_rises[$] - ctl_req_rises[0]) / (ctl_req_rises.size() - 1);
    $display("upd_ctl: mean gap %0d cycles", gap);
    if (gap < longint'(interval) - CTL_GAP_SLACK ||
        gap > longint'(interval + max) + CTL_GAP_SLACK) begin
      test_fail($sformatf("upd_ctl: controller updates %0d cycles apart on average", gap));
    end
  end

  // unanswered: each window ends at the maximum and counts an overrun
  reg_read(REG_UPD_OVERRUN, count_before);
  overruns = ctl_req_overruns;
  ctl_ack_silent = 1'b1;
  windows = ctl_req_windows;
  start = cycle;
  while (ctl_req_windows < windows + 3 && cycle - start < 4 * (interval + max)) @(posedge clk);
  while (ctl_upd_req && cycle - start < 4 * (interval + max)) @(posedge clk);
  wait_cycles(4);
  ctl_ack_silent = 1'b0;
  reg_read(REG_UPD_OVERRUN, count_after);
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_UPD_OVERRUN])
    test_fail($sformatf("upd_ctl: IRQ_STATUS %h after overruns", status));
  $display("upd_ctl: %0d unanswered windows, UPD_OVERRUN %0d to %0d", ctl_req_overruns - overruns,
           count_before[15:0], count_after[15:0]);
  if (ctl_req_overruns - overruns < 3 ||
      count_after[15:0] != count_before[15:0] + 16'(ctl_req_overruns - overruns)) begin
    test_fail($sformatf(
              "upd_ctl: UPD_OVERRUN went up by %0d for %0d unanswered windows",
              16'(count_after[15:0] - count_before[15:0]),
              ctl_req_overruns - overruns
              ));
  end

  // disabled
  reg_write(REG_UPD_INTERVAL, 32'h0);
  wait_cycles(4);
  windows = ctl_req_windows;
  replay_traffic(100, 4, 50);
  wait_cycles(3 * interval);
  if (ctl_req_windows != windows) test_fail("upd_ctl: controller update with UPD_INTERVAL of 0");
  read_back_pages();
endtask

// PHY and controller updates at random times under random traffic
task automatic test_upd_traffic();
  bit running;
  longint waited;
  longint window;
  reg_write(REG_UPD_INTERVAL, 32'($urandom_range(5000, 2000)));
  wait_init();
  u_axi.set_gaps(10, 10, 10, 20, 20);
  running = 1'b1;
  fork
    begin
      replay_traffic(1500, 8, 50);
      wait_idle();
      running = 1'b0;
    end
    while (running) begin
      wait_cycles($urandom_range(3000, 100));
      if (running) phy_update($urandom_range(300, 1), waited, window);
      if (running && window == 0) test_fail("upd_traffic: PHY update not acknowledged");
    end
  join
  $display("upd_traffic: %0d PHY windows, longest wait %0d cycles, %0d controller windows",
           upd_ack_windows, upd_ack_wait_max, ctl_req_windows);
  read_back_pages();
endtask


// weak-row message, CRC-8 with x^8 + x^2 + x + 1 over bits 47:8, most significant bit first
function automatic logic [47:0] weak_row_frame(logic [7:0] sequence_number, int unsigned bank,
                                               int unsigned row);
  logic [47:0] frame;
  logic [ 7:0] crc;
  logic        feedback;
  frame = {4'b1010, 4'b0001, sequence_number, 5'(bank), 3'b000, 16'(row), 8'h00};
  crc   = 8'h00;
  for (int i = 47; i >= 8; i--) begin
    feedback = crc[7] ^ frame[i];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc = crc ^ 8'h07;
  end
  frame[7:0] = crc;
  return frame;
endfunction

// the base die's wires are overridden while a frame is sent, with strobe gaps of up to max_gap
logic [NUM_PC-1:0][3:0] frame_data = '0;
logic [NUM_PC-1:0] frame_strobe = '0;

task automatic send_frame(int unsigned pc, logic [47:0] frame, int unsigned max_gap);
  @(negedge clk);
  frame_data   = '0;
  frame_strobe = '0;
  force sb_data = frame_data;
  force sb_strobe = frame_strobe;
  for (int nibble = SB_NIBBLES - 1; nibble >= 0; nibble--) begin
    frame_data[pc]   = frame[4*nibble+:4];
    frame_strobe[pc] = 1'b1;
    @(negedge clk);
    frame_data   = '0;
    frame_strobe = '0;
    if (nibble != 0 && max_gap != 0) repeat ($urandom_range(max_gap)) @(negedge clk);
  end
  release sb_data;
  release sb_strobe;
endtask

// self-refresh entry with supplemental refreshes pending and frames in flight: a burst of
// back-to-back frames keeps the receiver busy and the deadline queue filled while the self-refresh
// idle time runs out, so the entry must wait for the burst and for every weak row it names
task automatic test_sr_supplemental();
  int unsigned pc;
  int unsigned sr_idle;
  int unsigned frames;
  int unsigned banks[$];
  int unsigned rows[$];
  longint arrived[$];
  longint act_seen[$];
  longint burst_start;
  longint burst_end;
  longint sre_at;
  longint srx_before;
  logic [7:0] sequence_number;
  logic [31:0] status;
  longint start;
  bit sending;
  pc = $urandom_range(NUM_PC - 1);
  sr_idle = $urandom_range(250, 150);
  frames = 10;
  $display("sr_supplemental: %0d frames to pc%0d, PWR_SR_IDLE %0d", frames, pc, sr_idle);

  // message mode with one-interval sweeps, so the mode change is short
  set_all_bank_refresh();
  reg_write(REG_RET_SWEEP, 32'd1);
  reg_write(REG_RET_WINDOW, 32'd4000);
  reg_write(REG_RET_URGENT, 32'd1000);
  wait_init();
  reg_write(REG_RET_CTRL, 32'd2);
  start = cycle;
  do
    reg_read(REG_RET_STATUS, status);
  while ((status[9:8] != 2'd2 || status[1]) && cycle - start < 40000);
  if (status[9:8] != 2'd2 || status[1]) begin
    test_fail($sformatf("sr_supplemental: RET_STATUS %h, message mode not in effect", status));
    return;
  end
  u_axi.set_gaps(10, 10, 10, 10, 10);
  replay_traffic(60, 4, 50);
  wait_idle();

  power_setup(1'b1, 1'b1, 16, sr_idle);
  srx_before = srx_count[pc];
  sre_at = -1;
  sending = 1'b1;
  sequence_number = 8'($urandom());
  burst_start = cycle;
  burst_end = -1;
  fork
    begin
      for (int i = 0; i < frames && sre_at < 0; i++) begin
        banks.push_back($urandom_range(NUM_BANKS - 1));
        rows.push_back($urandom_range((1 << ROW_BITS) - 1));
        send_frame(pc, weak_row_frame(sequence_number, banks[i], rows[i]), 3);
        arrived.push_back(cycle);
        act_seen.push_back(-1);
        sequence_number++;
      end
      burst_end = cycle;
      sending   = 1'b0;
    end
    begin
      start = cycle;
      while (sre_at < 0 && cycle - start < 20000) begin
        @(posedge clk);
        if (phy_row_cmd[pc].op == ROW_ACT) begin
          foreach (banks[i]) begin
            if (act_seen[i] < 0 && phy_row_cmd[pc].bank == banks[i] &&
                phy_row_cmd[pc].row == rows[i]) begin
              act_seen[i] = cycle;
            end
          end
        end
        if (phy_row_cmd[pc].op == ROW_SRE) sre_at = cycle;
      end
    end
  join
  $display("sr_supplemental: frames from cycle %0d to %0d, SRE at %0d", burst_start, burst_end,
           sre_at);
  if (burst_end - burst_start <= sr_idle) begin
    test_fail("sr_supplemental: the burst ended before the idle time, the case was not reached");
  end
  if (sre_at < 0) test_fail("sr_supplemental: no SRE within 20000 cycles");
  else if (sre_at < burst_end) begin
    test_fail($sformatf("sr_supplemental: SRE at cycle %0d while frames were arriving", sre_at));
  end
  foreach (arrived[i]) begin
    $display("sr_supplemental: frame %0d bank %0d row %0d arrived at %0d, ACT at %0d", i, banks[i],
             rows[i], arrived[i], act_seen[i]);
    if (sre_at >= 0 && (act_seen[i] < 0 || act_seen[i] > sre_at)) begin
      test_fail($sformatf(
                "sr_supplemental: SRE at cycle %0d before the weak row of frame %0d was activated",
                sre_at,
                i
                ));
    end
  end

  // traffic wakes the channel with the data intact
  replay_traffic(60, 4, 50);
  read_back_pages();
  if (srx_count[pc] == srx_before) test_fail("sr_supplemental: no SRX for the traffic");
  corner_expect_supplemental_clean(pc, sre_at, burst_end);
endtask

// a PHY update requested while weak-row entries sit behind a held REF with slack inside the window:
// the REF keeps their banks closed to ACT, so the entries are still pending when the request rises
task automatic test_upd_deadline();
  localparam int unsigned WINDOW = 2000;
  localparam int unsigned URGENT = 500;
  localparam int unsigned FRAMES = 4;
  localparam int unsigned HELD = 1600;
  localparam int unsigned SLACK_AT_REQUEST = 700;
  int unsigned pc;
  int unsigned banks[FRAMES];
  int unsigned rows[FRAMES];
  longint arrived[FRAMES];
  longint act_seen[FRAMES];
  longint ref_start;
  longint request;
  longint ack_at;
  longint waited;
  longint window;
  longint slack;
  int unsigned strobes;
  int unsigned soon;
  int unsigned owed[NUM_PC];
  logic [31:0] stat;
  logic [31:0] dlq;
  logic [31:0] overruns_before;
  logic [31:0] overruns_after;
  bit watching;
  pc = $urandom_range(NUM_PC - 1);

  // message mode at a retention scaled by 128, all-bank refresh
  wait_init();
  set_all_bank_refresh();
  reg_write(REG_REF_LIMIT, {16'd4000, 16'd400});
  dev_set_busy_limit(4000);
  ret_configure(128, WINDOW, URGENT, 11, 2);
  ret_change(RET_MSG);
  u_axi.set_gaps(10, 10, 10, 10, 10);
  replay_traffic(100, 4, 50);
  wait_idle();
  reg_read(REG_UPD_OVERRUN, overruns_before);

  // distinct banks, so every entry needs its own ACT
  for (int i = 0; i < FRAMES; i++) begin
    banks[i] = (pc * 7 + i * 5) % NUM_BANKS;
    rows[i] = $urandom_range((1 << ROW_BITS) - 1);
    arrived[i] = -1;
    act_seen[i] = -1;
  end
  $display("upd_deadline: pc%0d, RET_WINDOW %0d, RET_URGENT %0d, UPD_WINDOW.MAX %0d, REF held %0d",
           pc, WINDOW, URGENT, tb_upd_max, HELD);

  ret_hold_refresh(pc, HELD);
  ref_start = cycle;
  ack_at = -1;
  watching = 1'b1;
  fork
    begin
      for (int i = 0; i < FRAMES; i++) dev_send_frame(pc, banks[i], rows[i], 1'b0);
    end

    // frame ends on the wires, weak-row ACTs on the pins, and the acknowledgement
    begin
      strobes = 0;
      while (watching) begin
        @(posedge clk);
        if (sb_strobe[pc] === 1'b1) begin
          strobes++;
          if (strobes % SB_NIBBLES == 0 && strobes / SB_NIBBLES <= FRAMES) begin
            arrived[strobes/SB_NIBBLES-1] = cycle;
          end
        end
        if (phy_row_cmd[pc].op == ROW_ACT) begin
          for (int i = 0; i < FRAMES; i++) begin
            if (act_seen[i] < 0 && arrived[i] >= 0 && phy_row_cmd[pc].bank == 5'(banks[i]) &&
                phy_row_cmd[pc].row == 16'(rows[i])) begin
              act_seen[i] = cycle;
            end
          end
        end
        if (phy_upd_ack && ack_at < 0) ack_at = cycle;
      end
    end

    begin
      while (arrived[0] < 0 && cycle - ref_start < 2000) @(posedge clk);
      if (arrived[0] < 0) begin
        test_fail("upd_deadline: no frame on the sideband within 2000 cycles of the REF");
        watching = 1'b0;
      end else begin

        // request once the oldest entry's slack is inside the soon band, while the REF still runs
        while (cycle < arrived[0] + longint'(WINDOW - SLACK_AT_REQUEST) - 4) @(posedge clk);
        reg_read(REG_RET_DLQ0 + APB_ADDR_W'(4 * pc), dlq);
        for (int n = 0; n < NUM_PC; n++) begin
          reg_read(ref_stat(n, 0), stat);
          owed[n] = stat[4:0];
        end
        if (cycle > ref_start + TIMING_DEFAULT.trfc + HELD - 100) begin
          test_fail("upd_deadline: the request came too late in the held REF");
        end

        // the rest of the REF, the refreshes owed, one ACT per entry and the drain
        tb_upd_ack_bound = (ref_start + TIMING_DEFAULT.trfc + HELD - cycle) + 64 +
            longint'(owed[0] + owed[1] + 2) * longint'(TIMING_DEFAULT.trfc + TIMING_DEFAULT.trp) +
            longint'(FRAMES) * longint'(TIMING_DEFAULT.trc);
        $display(
            "upd_deadline: request at cycle %0d, RET_DLQ count %0d, owed %0d and %0d, bound %0d",
            cycle + 1, dlq[6:0], owed[0], owed[1], tb_upd_ack_bound);
        phy_update(300, waited, window);
        request  = upd_req_cycle;
        watching = 1'b0;
      end
    end
  join

  // every entry that was soon at the request has its ACT before the window
  soon = 0;
  for (int i = 0; i < FRAMES; i++) begin
    slack = arrived[i] + longint'(WINDOW) - request;
    $display(
        "upd_deadline: frame %0d bank %0d row %0d ended at %0d, slack %0d at the request, ACT at %0d",
        i, banks[i], rows[i], arrived[i], slack, act_seen[i]);
    if (arrived[i] < 0 || arrived[i] >= request) continue;
    if (slack < longint'(URGENT + tb_upd_max)) soon++;
    if (slack < longint'(URGENT + tb_upd_max) && act_seen[i] >= 0 && act_seen[i] < request) begin
      test_fail($sformatf("upd_deadline: frame %0d served at %0d before the request", i, act_seen[i]
                ));
    end
    if (slack < longint'(URGENT + tb_upd_max) && ack_at >= 0 &&
        (act_seen[i] < 0 || act_seen[i] >= ack_at)) begin
      test_fail($sformatf(
                "upd_deadline: acknowledgement at cycle %0d before the ACT of frame %0d (bank %0d row %0d, slack %0d at the request)",
                ack_at,
                i,
                banks[i],
                rows[i],
                slack
                ));
    end
  end
  $display(
      "upd_deadline: %0d entries soon at the request, acknowledged at %0d after %0d cycles, window %0d",
      soon, ack_at, waited, window);
  if (soon == 0)
    test_fail("upd_deadline: no entry was soon at the request, the case was not reached");
  if (dlq[6:0] == 0) test_fail("upd_deadline: RET_DLQ count 0 at the request");
  if (ack_at < 0) test_fail("upd_deadline: no acknowledgement");
  else if (ack_at - request > tb_upd_ack_bound) begin
    test_fail($sformatf(
              "upd_deadline: acknowledged %0d cycles after the request, bound %0d",
              ack_at - request,
              tb_upd_ack_bound
              ));
  end
  reg_read(REG_UPD_OVERRUN, overruns_after);
  if (overruns_after != overruns_before)
    test_fail("upd_deadline: overrun counted for a short window");

  // traffic after the window, then the retention record
  replay_traffic(100, 4, 50);
  read_back_pages();
  wait_cycles(2 * WINDOW);
  ret_expect_clean(RET_MSG, "upd_deadline");
endtask

// Refresh reference for the update windows, from the rules of Refresh at the reference timing,
// 1X and no pull-in. Bank intervals are counted from the end of initialization, which the pins
// do not show exactly: it is taken as the second REF of the reset sequence and its wait of 16
// cycles, so the urgent point is known to within UPD_REF_TOL cycles.
localparam int unsigned UPD_REF_INIT_REFS = 2;
localparam int unsigned UPD_REF_INIT_WAIT = 16;
localparam int unsigned UPD_REF_LEAD = 16;
localparam int unsigned UPD_REF_TOL = 8;

bit upd_ref_on = 1'b0;
bit upd_ref_per_bank = 1'b1;
int unsigned upd_ref_postpone = 8;
longint upd_ref_start[NUM_PC];
int unsigned upd_ref_init_seen[NUM_PC];
int unsigned upd_ref_phase[NUM_PC];
int upd_ref_balance[NUM_PC];
logic [NUM_BANKS-1:0] upd_ref_round[NUM_PC];
bit upd_ref_running[NUM_PC];
longint upd_ref_end[NUM_PC];
bit upd_ref_busy_excess[NUM_PC];
longint upd_ref_excess_cycle[NUM_PC];

function automatic int upd_ref_limit();
  int floor;
  floor = (upd_ref_postpone == 0) ? 1 : int'(upd_ref_postpone);
  return upd_ref_per_bank ? floor : (floor - 1) * NUM_BANKS + 1;
endfunction

function automatic int upd_ref_owed(int unsigned pc);
  if (upd_ref_balance[pc] <= 0) return 0;
  return upd_ref_per_bank ? upd_ref_balance[pc] : (upd_ref_balance[pc] + NUM_BANKS - 1) / NUM_BANKS;
endfunction

function automatic bit upd_ref_valid(int unsigned pc);
  return upd_ref_on && upd_ref_init_seen[pc] >= UPD_REF_INIT_REFS && cycle >= upd_ref_start[pc];
endfunction

// Urgent at the limit, or one below it with the next bank interval ending within the lead. An
// all-bank REF that is still running, also one held by busy, keeps it from being urgent,
// because no REF can be issued before it ends.
function automatic bit upd_ref_urgent(int unsigned pc);
  int limit;
  bit near;
  if (!upd_ref_valid(pc)) return 1'b0;
  if (!upd_ref_per_bank && upd_ref_running[pc]) return 1'b0;
  limit = upd_ref_limit();
  near  = upd_ref_phase[pc] + UPD_REF_LEAD * NUM_BANKS >= TIMING_DEFAULT.trefi;
  return upd_ref_balance[pc] >= limit || (upd_ref_balance[pc] == limit - 1 && near);
endfunction

function automatic bit upd_ref_any_urgent();
  return upd_ref_urgent(0) || upd_ref_urgent(1);
endfunction

// per-bank to all-bank gives up the banks already refreshed in the round
task automatic upd_ref_all_bank(int unsigned postpone);
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (upd_ref_per_bank) upd_ref_balance[pc] += $countones(upd_ref_round[pc]);
    upd_ref_round[pc] = '0;
  end
  upd_ref_per_bank = 1'b0;
  upd_ref_postpone = postpone;
endtask

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC && upd_ref_on; pc++) begin
    if (!rst_n) begin
      upd_ref_init_seen[pc] = 0;
      upd_ref_start[pc] = 0;
      upd_ref_phase[pc] = 0;
      upd_ref_balance[pc] = 0;
      upd_ref_round[pc] = '0;
      upd_ref_running[pc] = 1'b0;
      upd_ref_busy_excess[pc] = 1'b0;
      upd_ref_excess_cycle[pc] = -1;
    end else if (upd_ref_init_seen[pc] < UPD_REF_INIT_REFS) begin
      if (phy_row_cmd[pc].op == ROW_REF) begin
        upd_ref_init_seen[pc]++;
        upd_ref_start[pc] = cycle + UPD_REF_INIT_WAIT;
      end
    end else begin
      // bank intervals
      if (cycle >= upd_ref_start[pc]) begin
        upd_ref_phase[pc] += NUM_BANKS;
        if (upd_ref_phase[pc] >= TIMING_DEFAULT.trefi) begin
          upd_ref_phase[pc] -= TIMING_DEFAULT.trefi;
          upd_ref_balance[pc]++;
          if (upd_ref_owed(
                  pc
              ) > int'(upd_ref_postpone) && !upd_ref_busy_excess[pc] &&
                  upd_ref_excess_cycle[pc] < 0) begin
            upd_ref_excess_cycle[pc] = cycle;
          end
        end
      end

      // refreshes on the pins, and the all-bank REF that runs until tRFC and busy have passed
      if (phy_row_cmd[pc].op == ROW_REFPB) begin
        upd_ref_balance[pc]--;
        upd_ref_round[pc][phy_row_cmd[pc].bank] = 1'b1;
        if (upd_ref_round[pc] == '1) upd_ref_round[pc] = '0;
      end
      if (phy_row_cmd[pc].op == ROW_REF) begin
        upd_ref_balance[pc] -= NUM_BANKS;
        if (!upd_ref_per_bank && upd_ref_balance[pc] < 1 - NUM_BANKS) begin
          upd_ref_balance[pc] = 1 - NUM_BANKS;
        end
        upd_ref_running[pc] = 1'b1;
        upd_ref_end[pc] = cycle + TIMING_DEFAULT.trfc;
      end else if (upd_ref_running[pc] && cycle >= upd_ref_end[pc] && !dev_busy[pc]) begin
        upd_ref_running[pc] = 1'b0;
      end
      if (upd_ref_per_bank && upd_ref_balance[pc] < 0) upd_ref_balance[pc] = 0;

      // Only a busy extension lets the owed count pass the limit, until it is back within it.
      // Otherwise a refresh must reach the pins before the count passes the limit, within the
      // tolerance of the reference.
      if (dev_busy[pc]) upd_ref_busy_excess[pc] = 1'b1;
      else if (upd_ref_owed(pc) <= int'(upd_ref_postpone)) upd_ref_busy_excess[pc] = 1'b0;
      if (upd_ref_owed(pc) <= int'(upd_ref_postpone) || upd_ref_busy_excess[pc]) begin
        upd_ref_excess_cycle[pc] = -1;
      end
      if (upd_ref_excess_cycle[pc] >= 0 && cycle - upd_ref_excess_cycle[pc] > UPD_REF_TOL) begin
        test_fail($sformatf(
                  "pc%0d: more than POSTPONE_MAX %0d refreshes owed from cycle %0d by the reference",
                  pc,
                  upd_ref_postpone,
                  upd_ref_excess_cycle[pc]
                  ));
        upd_ref_excess_cycle[pc] = -1;
      end
    end
  end
end

// Every window is checked against the reference: it opens with at most one refresh owed on
// either lane (a bank interval can end in the drain), and it closes in the cycle after refresh
// turns urgent unless it has ended before.
bit upd_ref_open = 1'b0;
bit upd_ref_phy = 1'b0;
bit upd_ref_ack_rose = 1'b0;
bit upd_ref_ack_done = 1'b0;
bit upd_ref_req_fell = 1'b0;
longint upd_ref_open_cycle;
longint upd_ref_urgent_cycle = -1;
longint upd_ref_late_reported = -1;
longint upd_ref_closes = 0;
longint upd_ref_offset = 0;
bit upd_ref_was_early = 1'b0;

// the first cycle within the next cycles in which refresh turns urgent on either lane, or -1
function automatic longint upd_ref_urgent_ahead(int unsigned cycles);
  int unsigned phase;
  int balance;
  int limit;
  limit = upd_ref_limit();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    phase   = upd_ref_phase[pc];
    balance = upd_ref_balance[pc];
    for (int unsigned ahead = 1; ahead <= cycles; ahead++) begin
      phase += NUM_BANKS;
      if (phase >= TIMING_DEFAULT.trefi) begin
        phase -= TIMING_DEFAULT.trefi;
        balance++;
      end
      if (!upd_ref_per_bank && upd_ref_running[pc] &&
          (dev_busy[pc] || cycle + ahead < upd_ref_end[pc]))
        continue;
      if (balance >= limit ||
          (balance == limit - 1 && phase + UPD_REF_LEAD * NUM_BANKS >= TIMING_DEFAULT.trefi))
        return cycle + ahead;
    end
  end
  return -1;
endfunction

always @(posedge clk) begin
  if (!upd_ref_on || !rst_n || !upd_ref_valid(0) || !upd_ref_valid(1)) begin
    upd_ref_open = 1'b0;
  end else if (!upd_ref_open) begin
    if (phy_upd_ack || ctl_upd_req) begin
      upd_ref_open = 1'b1;
      upd_ref_phy = phy_upd_ack;
      upd_ref_ack_rose = 1'b0;
      upd_ref_ack_done = 1'b0;
      upd_ref_req_fell = 1'b0;
      upd_ref_open_cycle = cycle;
      upd_ref_urgent_cycle = upd_ref_any_urgent() ? cycle : -1;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (upd_ref_owed(pc) > 1) begin
          test_fail($sformatf(
                    "%s update window opened at cycle %0d with %0d refreshes owed on pc%0d by the reference",
                    phy_upd_ack ? "PHY" : "controller",
                    cycle,
                    upd_ref_owed(
                        pc
                    ),
                    pc
                    ));
        end
      end
    end
  end else if (upd_ref_phy ? phy_upd_ack : ctl_upd_req) begin
    if (!phy_upd_req) upd_ref_req_fell = 1'b1;
    if (ctl_upd_ack) upd_ref_ack_rose = 1'b1;
    else if (upd_ref_ack_rose) upd_ref_ack_done = 1'b1;
    if (upd_ref_urgent_cycle < 0 && upd_ref_any_urgent()) upd_ref_urgent_cycle = cycle;
    if (upd_ref_urgent_cycle >= 0 && cycle > upd_ref_urgent_cycle + 1 + UPD_REF_TOL &&
        upd_ref_late_reported != upd_ref_open_cycle) begin
      upd_ref_late_reported = upd_ref_open_cycle;
      test_fail($sformatf(
                "update window of cycle %0d still open at cycle %0d, refresh urgent at cycle %0d by the reference",
                upd_ref_open_cycle,
                cycle,
                upd_ref_urgent_cycle
                ));
    end
  end else begin
    // closed: early, when neither the request nor the acknowledgement ended it before MAX
    upd_ref_open = 1'b0;
    upd_ref_was_early = (upd_ref_phy ? phy_upd_req && !upd_ref_req_fell : !upd_ref_ack_done) &&
        cycle - upd_ref_open_cycle < longint'(tb_upd_max);
    if (upd_ref_was_early) begin
      upd_ref_closes++;
      if (upd_ref_urgent_cycle < 0) upd_ref_urgent_cycle = upd_ref_urgent_ahead(UPD_REF_TOL + 1);
      if (upd_ref_urgent_cycle < 0) begin
        test_fail($sformatf(
                  "update window of cycle %0d closed early at cycle %0d, refresh not urgent by the reference",
                  upd_ref_open_cycle,
                  cycle
                  ));
      end else begin
        upd_ref_offset = cycle - upd_ref_urgent_cycle - 1;
        $display(
            "update window of cycle %0d closed early at cycle %0d, %0d cycles from the cycle after refresh turned urgent by the reference",
            upd_ref_open_cycle, cycle, upd_ref_offset);
      end
    end
  end
end

// A PHY update held far past the refresh budget with UPD_WINDOW.MAX at its largest, at a high
// rate, optionally raised four times more by a retention fallback, and with the device's
// retention check scaled into the run. The window must close as an overrun once refresh turns
// urgent (PHY update, Refresh), so the owed count never passes POSTPONE_MAX and no row is lost.
localparam int unsigned UPD_REFRESH_SCALE = 128;
localparam int unsigned UPD_REFRESH_POSTPONE = 8;
localparam int unsigned UPD_REFRESH_LEAD = 16;

task automatic test_upd_refresh();
  int unsigned per_bank;
  int unsigned code;
  int unsigned fallback;
  int unsigned rate;
  int unsigned hold;
  int unsigned owed;
  int unsigned owed_max;
  int unsigned limit_intervals;
  int unsigned rounds;
  real bank_interval;
  real mode_interval;
  real upper;
  real lower;
  longint start;
  longint ack_at;
  longint window;
  longint windows_before;
  logic [31:0] stat;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] status;
  bit slverr;
  bit watching;
  if (!$value$plusargs("PER_BANK=%d", per_bank)) per_bank = 1;
  if (!$value$plusargs("CODE=%d", code)) code = 2;
  if (!$value$plusargs("FALLBACK=%d", fallback)) fallback = 0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  rate = (1 << shift_of(2'(code))) * ((fallback != 0) ? 4 : 1);

  // per-bank refresh is used only while a REFpb can be forced within a bank interval
  if (TIMING_DEFAULT.trefi < 16 * NUM_BANKS * rate) per_bank = 0;

  // the budget in bank intervals (Refresh): POSTPONE_MAX REFpb, or in all-bank refresh the
  // first balance past POSTPONE_MAX - 1 REFs
  bank_interval = real'(TIMING_DEFAULT.trefi) / real'(NUM_BANKS * rate);
  mode_interval = (per_bank != 0) ? bank_interval : real'(TIMING_DEFAULT.trefi) / real'(rate);
  limit_intervals = (per_bank != 0) ? UPD_REFRESH_POSTPONE :
      (UPD_REFRESH_POSTPONE - 1) * NUM_BANKS + 1;

  // Opened with nothing owed or pulled in, the window lasts fewer than POSTPONE_MAX intervals
  // of the mode. It cannot close before the balance is one short of the limit with the next
  // interval within the lead, less one interval that may end between the drain and the
  // acknowledgement, and the cycle in which the acknowledgement falls.
  upper = real'(UPD_REFRESH_POSTPONE) * mode_interval;
  lower = real'(limit_intervals - 2) * bank_interval - real'(UPD_REFRESH_LEAD) - 2.0;
  hold = 4 * int'(upper) + 2000;
  $display(
      "upd_refresh: per-bank %0d in use, rate %0dX, bank interval %0.2f, window between %0.1f and %0.1f cycles, request held %0d",
      per_bank, rate, bank_interval, lower, upper, hold);

  // no pull-in, so every window opens with a balance of zero
  reg_write(REG_REF_CTRL, {12'd0, 4'd0, 4'd0, 4'(UPD_REFRESH_POSTPONE), 7'd0, 1'(per_bank)});
  reg_write(REG_UPD_WINDOW, 32'hffff);
  reg_expect(REG_UPD_WINDOW, 32'hffff, "UPD_WINDOW");
  tb_upd_max = 32'hffff;
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_UPD_OVERRUN);
  set_device_postpone(UPD_REFRESH_POSTPONE);

  // the owed refreshes at a high rate can take several thousand cycles to work off
  tb_upd_ack_bound = 20000;
  wait_init();
  if (fallback != 0) begin
    ret_setup_scaled(255);
    ret_change(RET_BUSY);
  end else begin
    set_device_scale(UPD_REFRESH_SCALE);
  end
  temp_rate = 2'(code);
  set_device_rate(2'(code));
  wait_cycles(2000);
  ret_expect_rate(shift_of(2'(code)), "upd_refresh");

  // a busy timeout in busy mode starts the fallback, which lasts 255 clean sweeps
  if (fallback != 0) begin
    reg_write(REG_REF_LIMIT, {16'd60, 16'd400});
    dev_set_busy_limit(60);
    ret_hold_refresh(0, TIMING_DEFAULT.trfc + 100);
    wait_cycles(1500);
    reg_write(REG_REF_LIMIT, {16'd400, 16'd400});
    dev_set_busy_limit(400);
    ret_expect_rate(shift_of(2'(code)) + 2, "upd_refresh in fallback");
  end
  u_axi.set_gaps(10, 10, 10, 10, 10);

  for (int round = 0; round < rounds; round++) begin
    replay_traffic(60, 4, 50);
    wait_idle();
    reg_read(REG_UPD_OVERRUN, count_before);
    windows_before = upd_ack_windows;
    phy_upd_req <= 1'b1;
    start = cycle;
    while (!phy_upd_ack && cycle - start < tb_upd_ack_bound) @(posedge clk);
    if (!phy_upd_ack) begin
      phy_upd_req <= 1'b0;
      test_fail("upd_refresh: no acknowledgement");
      break;
    end

    // the owed count is read on both lanes throughout the window and shortly after it
    ack_at   = cycle;
    owed_max = 0;
    watching = 1'b1;
    fork
      begin
        while (phy_upd_ack && cycle - ack_at < hold) @(posedge clk);
        window = cycle - ack_at;
        wait_cycles(int'(2.0 * mode_interval));
        watching = 1'b0;
      end
      while (watching) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          u_apb.read(ref_stat(pc, 0), stat, slverr);
          owed = stat[4:0];
          if (owed > owed_max) owed_max = owed;
        end
      end
    join
    $display(
        "upd_refresh: round %0d, acknowledged after %0d cycles, window %0d cycles, most owed %0d",
        round, ack_at - start, window, owed_max);
    if (real'(window) >= upper || real'(window) < lower) begin
      test_fail($sformatf(
                "upd_refresh: window of %0d cycles, the refresh rule gives %0.1f to %0.1f",
                window,
                lower,
                upper
                ));
    end
    if (owed_max > UPD_REFRESH_POSTPONE) begin
      test_fail($sformatf(
                "upd_refresh: %0d refreshes owed around the window, POSTPONE_MAX %0d",
                owed_max,
                UPD_REFRESH_POSTPONE
                ));
    end

    // the request stays high: traffic runs and no second window opens
    replay_traffic(20, 2, 50);
    wait_idle();
    while (cycle - start < longint'(hold)) @(posedge clk);
    if (upd_ack_windows != windows_before + 1) begin
      test_fail($sformatf(
                "upd_refresh: %0d windows for one request", upd_ack_windows - windows_before));
    end
    phy_upd_req <= 1'b0;
    wait_cycles(4);
    reg_read(REG_UPD_OVERRUN, count_after);
    if (count_after[15:0] != count_before[15:0] + 16'd1) begin
      test_fail($sformatf(
                "upd_refresh: UPD_OVERRUN went from %0d to %0d for one window closed by refresh",
                count_before[15:0],
                count_after[15:0]
                ));
    end
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_UPD_OVERRUN]) test_fail($sformatf("upd_refresh: IRQ_STATUS %h", status));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_UPD_OVERRUN);
  end
  read_back_pages();
  if (dev_retention_violations() != 0) test_fail("upd_refresh: rows lost");
endtask

// Update windows closed by urgent refresh at 1X without pull-in: a PHY and a controller window
// in per-bank refresh, a PHY window opened while a REFpb is held by busy, which closes at the
// urgent point, and one opened while an all-bank REF is held by busy, which stays open until
// busy falls. The reference checks each close and the refreshes after it.
// The all-bank REF is held for 4,000 cycles by default, so that the balance rises from its
// floor past the urgent point of POSTPONE_MAX 2 and stays within the limit.
localparam int unsigned UPD_URGENT_BUSY = 4000;

// A REFpb held by busy also holds every REFpb issued beside it, so a hold much longer than
// the window would let the owed count pass POSTPONE_MAX after it.
localparam int unsigned UPD_URGENT_BUSY_REFPB = 1000;

task automatic upd_urgent_overrun(string what, logic [31:0] count_before);
  logic [31:0] count_after;
  logic [31:0] status;
  reg_read(REG_UPD_OVERRUN, count_after);
  if (count_after[15:0] != count_before[15:0] + 16'd1) begin
    test_fail($sformatf(
              "upd_urgent: %s: UPD_OVERRUN went from %0d to %0d for one window closed by refresh",
              what,
              count_before[15:0],
              count_after[15:0]
              ));
  end
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_UPD_OVERRUN]) test_fail($sformatf("upd_urgent: %s: IRQ_STATUS %h", what, status));
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_UPD_OVERRUN);
endtask

task automatic upd_urgent_closed(string what, longint closes, longint window, real upper);
  wait_cycles(2);
  $display("upd_urgent: %s window of %0d cycles", what, window);
  if (upd_ref_closes != closes + 1) begin
    test_fail(
        $sformatf(
        "upd_urgent: %s: %0d windows closed by refresh, expected 1", what, upd_ref_closes - closes
        ));
  end
  if (real'(window) >= upper) begin
    test_fail($sformatf(
              "upd_urgent: %s window of %0d cycles, at most %0.1f with POSTPONE_MAX %0d",
              what,
              window,
              upper,
              upd_ref_postpone
              ));
  end
endtask

task automatic test_upd_urgent();
  real bank_interval;
  longint start;
  longint opened;
  longint closes;
  longint windows;
  longint ref_at;
  longint refreshes;
  int unsigned busy;
  logic [31:0] count_before;
  upd_ref_on = 1'b1;
  if (!$value$plusargs("BUSY=%d", busy)) busy = UPD_URGENT_BUSY;
  bank_interval = real'(TIMING_DEFAULT.trefi) / real'(NUM_BANKS);

  // no pull-in, so that every window opens with a balance of zero or one
  reg_write(REG_REF_CTRL, 32'h0000_0801);
  reg_write(REG_REF_LIMIT, {16'(2 * busy), 16'd400});
  reg_write(REG_UPD_WINDOW, 32'hffff);
  tb_upd_max = 32'hffff;
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_UPD_OVERRUN);
  set_device_postpone(8);
  dev_set_busy_limit(2 * busy);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  replay_traffic(60, 4, 50);
  wait_idle();

  // PHY window in per-bank refresh, with the request held past the close
  reg_read(REG_UPD_OVERRUN, count_before);
  closes  = upd_ref_closes;
  windows = upd_ack_windows;
  phy_upd_req <= 1'b1;
  start = cycle;
  while (!phy_upd_ack && cycle - start < tb_upd_ack_bound) @(posedge clk);
  if (!phy_upd_ack) test_fail("upd_urgent: PHY update not acknowledged");
  opened = cycle;
  while (phy_upd_ack && cycle - opened < 20 * longint'(bank_interval)) @(posedge clk);
  upd_urgent_closed("per-bank PHY", closes, cycle - opened, 8.0 * bank_interval);
  replay_traffic(20, 2, 50);
  wait_idle();
  wait_cycles(200);
  if (upd_ack_windows != windows + 1) begin
    test_fail($sformatf("upd_urgent: %0d windows for one held request", upd_ack_windows - windows));
  end
  phy_upd_req <= 1'b0;
  wait_cycles(4);
  upd_urgent_overrun("per-bank PHY", count_before);

  // unanswered controller window in per-bank refresh, due once and then turned off
  reg_read(REG_UPD_OVERRUN, count_before);
  closes = upd_ref_closes;
  ctl_ack_silent = 1'b1;
  reg_write(REG_UPD_INTERVAL, 32'd100);
  start = cycle;
  while (!ctl_upd_req && cycle - start < tb_upd_ack_bound) @(posedge clk);
  opened = cycle;
  reg_write(REG_UPD_INTERVAL, 32'd0);
  if (!ctl_upd_req) test_fail("upd_urgent: no controller update");
  while (ctl_upd_req && cycle - opened < 20 * longint'(bank_interval)) @(posedge clk);
  upd_urgent_closed("per-bank controller", closes, cycle - opened, 8.0 * bank_interval);
  wait_cycles(4);
  ctl_ack_silent = 1'b0;
  upd_urgent_overrun("per-bank controller", count_before);

  // per-bank refresh: a PHY window opened while a REFpb is held by busy closes at the urgent
  // point all the same
  reg_read(REG_UPD_OVERRUN, count_before);
  closes = upd_ref_closes;
  device_extend_busy(0, UPD_URGENT_BUSY_REFPB);
  device_extend_busy(1, UPD_URGENT_BUSY_REFPB);
  start = cycle;
  while (!corner_any_held() && cycle - start < 2 * TIMING_DEFAULT.trefi) @(posedge clk);
  if (!corner_any_held()) test_fail("upd_urgent: no REFpb held by busy");
  ref_at = cycle;
  phy_upd_req <= 1'b1;
  while (!phy_upd_ack && cycle - ref_at < tb_upd_ack_bound) @(posedge clk);
  opened = cycle;
  if (!phy_upd_ack) test_fail("upd_urgent: PHY update not acknowledged during the busy REFpb");
  else if (!corner_any_held()) test_fail("upd_urgent: window opened after the busy REFpb ended");
  while (phy_upd_ack && cycle - opened < 20 * longint'(bank_interval)) @(posedge clk);
  if (dev_busy == '0) test_fail("upd_urgent: window over the busy REFpb lasted until busy fell");
  upd_urgent_closed("per-bank PHY over busy", closes, cycle - opened, 8.0 * bank_interval);
  phy_upd_req <= 1'b0;
  wait_cycles(4);
  upd_urgent_overrun("per-bank PHY over busy", count_before);
  while (dev_busy != '0) @(posedge clk);

  // all-bank refresh with POSTPONE_MAX 2: a PHY window opened while a REF is held by busy
  replay_traffic(20, 2, 50);
  wait_idle();
  upd_ref_all_bank(2);
  reg_write(REG_REF_CTRL, 32'h0000_0200);

  // The banks of the round come back as owed bank intervals. After the first REF the next one
  // is issued as soon as one interval is owed, and busy holds that one.
  refreshes = config_refresh_count[0];
  start = cycle;
  while (config_refresh_count[0] == refreshes && cycle - start < 2 * TIMING_DEFAULT.trefi) begin
    @(posedge clk);
  end
  reg_read(REG_UPD_OVERRUN, count_before);
  closes = upd_ref_closes;
  device_extend_busy(0, busy);
  device_extend_busy(1, busy);
  start = cycle;
  while (!corner_any_held() && cycle - start < 4 * TIMING_DEFAULT.trefi) @(posedge clk);
  if (!corner_any_held()) test_fail("upd_urgent: no REF held by busy");
  ref_at = cycle;
  phy_upd_req <= 1'b1;
  while (!phy_upd_ack && cycle - ref_at < tb_upd_ack_bound) @(posedge clk);
  opened = cycle;
  if (!phy_upd_ack) test_fail("upd_urgent: PHY update not acknowledged during the busy REF");
  else if (!corner_any_held()) test_fail("upd_urgent: window opened after the busy REF ended");
  while (phy_upd_ack && cycle - opened < 2 * busy) @(posedge clk);
  $display("upd_urgent: busy window opened at cycle %0d, %0d cycles after the REF was held",
           opened, opened - ref_at);
  if (dev_busy != '0) test_fail("upd_urgent: window closed while the REF was still held by busy");
  upd_urgent_closed("all-bank PHY over busy", closes, cycle - opened, real'(busy));
  phy_upd_req <= 1'b0;
  wait_cycles(4);
  upd_urgent_overrun("all-bank PHY over busy", count_before);
  replay_traffic(40, 4, 50);
  read_back_pages();
  if (dev_retention_violations() != 0) test_fail("upd_urgent: rows lost");
endtask

task automatic run_power_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "power_down": fork begin test_random_start(); test_power_down(); end join
    "self_refresh": fork begin test_random_start(); test_self_refresh(); end join
    "power_reset": fork begin test_random_start(); test_power_reset(); end join
    "power_parity": fork begin test_random_start(); test_power_parity(); end join
    "upd_owed": fork begin test_random_start(); test_upd_owed(); end join
    "upd_overrun": fork begin test_random_start(); test_upd_overrun(); end join
    "upd_ctl": fork begin test_random_start(); test_upd_ctl(); end join
    "upd_traffic": fork begin test_random_start(); test_upd_traffic(); end join
    "sr_supplemental": fork begin test_random_start(); test_sr_supplemental(); end join
    "upd_deadline": fork begin test_random_start(); test_upd_deadline(); end join
    "upd_refresh": fork begin test_random_start(); test_upd_refresh(); end join
    "upd_urgent": fork begin test_random_start(); test_upd_urgent(); end join
    "power_ref_race": fork begin test_random_start(); test_power_ref_race(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
