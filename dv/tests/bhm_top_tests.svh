// registers, addresses and reset values from the register header
localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
localparam logic [APB_ADDR_W-1:0] REG_PARAMS = 12'h008;
localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00c;
localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
localparam logic [APB_ADDR_W-1:0] REG_TIM0 = 12'h040;
localparam logic [APB_ADDR_W-1:0] REG_TIM_COMMIT = 12'h070;
localparam logic [APB_ADDR_W-1:0] REG_MAP_BANK0 = 12'h084;
localparam logic [APB_ADDR_W-1:0] REG_MAP_SLOT0 = 12'h0a0;
localparam logic [APB_ADDR_W-1:0] REG_REF_CTRL = 12'h0c0;
localparam logic [APB_ADDR_W-1:0] REG_SCHED_WM = 12'h100;
localparam logic [APB_ADDR_W-1:0] REG_SCHED_AGE = 12'h104;
localparam logic [APB_ADDR_W-1:0] REG_SCHED_PAGE = 12'h108;
localparam logic [APB_ADDR_W-1:0] REG_EMPTY = 12'hffc;

// retention registers
localparam logic [APB_ADDR_W-1:0] REG_RET_CTRL = 12'h200;
localparam logic [APB_ADDR_W-1:0] REG_RET_WINDOW = 12'h204;
localparam logic [APB_ADDR_W-1:0] REG_RET_URGENT = 12'h208;
localparam logic [APB_ADDR_W-1:0] REG_RET_EXIT = 12'h20c;
localparam logic [APB_ADDR_W-1:0] REG_RET_WHEEL = 12'h210;
localparam logic [APB_ADDR_W-1:0] REG_RET_STATUS = 12'h214;
localparam logic [APB_ADDR_W-1:0] REG_RET_COUNT0 = 12'h218;
localparam logic [APB_ADDR_W-1:0] REG_RET_COUNT1 = 12'h21c;
localparam logic [APB_ADDR_W-1:0] REG_RET_COUNT2 = 12'h220;
localparam logic [APB_ADDR_W-1:0] REG_RET_SWEEP = 12'h224;
localparam logic [APB_ADDR_W-1:0] REG_RET_DLQ0 = 12'h228;
localparam logic [APB_ADDR_W-1:0] REG_WR_ADDR = 12'h230;
localparam logic [APB_ADDR_W-1:0] REG_WR_DATA0 = 12'h234;
localparam logic [APB_ADDR_W-1:0] REG_WR_DATA1 = 12'h238;
localparam logic [APB_ADDR_W-1:0] REG_RET_TABLE_LEN = 12'h23c;

// traffic helpers
function automatic logic [AXI_ADDR_W-1:0] random_page();
  return random_line() & ~AXI_ADDR_W'(12'hfff);
endfunction

function automatic axi_burst_e random_burst();
  case ($urandom_range(
      5
  ))
    0: return AXI_BURST_FIXED;
    1: return AXI_BURST_WRAP;
    default: return AXI_BURST_INCR;
  endcase
endfunction

function automatic axi_cmd_t random_cmd(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] page,
                                        int unsigned max_lines);
  axi_burst_e burst;
  int unsigned size;
  int unsigned len;
  logic [AXI_ADDR_W-1:0] addr;
  burst = random_burst();
  size  = ($urandom_range(3) == 0) ? $urandom_range(5) : 6;
  addr  = page + AXI_ADDR_W'($urandom_range(4095));
  case (burst)
    AXI_BURST_WRAP: len = (2 << $urandom_range(3)) - 1;
    AXI_BURST_FIXED: len = $urandom_range(7);
    default: len = $urandom_range(((max_lines * 64) >> size) - 1);
  endcase
  return make_cmd(id, addr, len, size, burst);
endfunction

function automatic void issue_random(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] page,
                                     int unsigned max_lines, int unsigned write_pct);
  axi_cmd_t cmd;
  cmd = random_cmd(id, page, max_lines);
  if ($urandom_range(99) < write_pct) begin
    cmd.lock = ($urandom_range(15) == 0);
    u_axi.write_random(cmd, $urandom_range(3) == 0);
  end else begin
    cmd.lock = ($urandom_range(15) == 0);
    u_axi.push_ar(cmd);
  end
endfunction

// keeps the master queues short so traffic stays interleaved
task automatic throttle(int unsigned limit);
  while (u_axi.pending() > limit) @(posedge clk);
endtask

function automatic void write_line(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr);
  u_axi.write_random(make_cmd(id, addr, 0, 6, AXI_BURST_INCR), 1'b0);
endfunction

function automatic void read_line(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr);
  u_axi.push_ar(make_cmd(id, addr, 0, 6, AXI_BURST_INCR));
endfunction

// write then read back every burst shape in a set of pages
task automatic write_read_back(axi_cmd_t cmds[$], bit partial);
  foreach (cmds[i]) u_axi.write_random(cmds[i], partial);
  wait_idle();
  foreach (cmds[i]) begin
    axi_cmd_t cmd;
    cmd = cmds[i];
    cmd.id = random_id(64);
    u_axi.push_ar(cmd);
  end
  wait_idle();
endtask

// directed tests
task automatic test_smoke();
  logic [AXI_ADDR_W-1:0] addr;
  wait_init();
  addr = random_line();
  write_line(16'h1, addr);
  wait_idle();
  read_line(16'h2, addr);
  wait_idle();
  u_axi.write_random(make_cmd(16'h3, addr + 8, 0, 3, AXI_BURST_INCR), 1'b0);
  wait_idle();
  read_line(16'h4, addr);
  u_axi.push_ar(make_cmd(16'h5, addr + 8, 0, 3, AXI_BURST_INCR));
endtask

task automatic test_bursts();
  axi_cmd_t cmds[$];
  int unsigned lengths[] = '{0, 1, 2, 3, 7, 15, 16, 31, 63, 127, 255};
  u_axi.set_gaps(10, 10, 10, 20, 20);

  // INCR at every size and length, kept inside 4 KB
  for (int size = 0; size <= 6; size++) begin
    foreach (lengths[l]) begin
      cmds.push_back(make_cmd(random_id(64), random_page(), lengths[l], size, AXI_BURST_INCR));
    end
    write_read_back(cmds, size < 6);
    cmds.delete();
  end

  // WRAP 2, 4, 8 and 16 at every size, from every beat of the container
  for (int size = 0; size <= 6; size++) begin
    for (int wrap = 1; wrap <= 4; wrap++) begin
      cmds.push_back(make_cmd(
                     random_id(
                         64
                     ),
                     random_page() + AXI_ADDR_W'($urandom_range(
                         4095
                     )),
                     (1 << wrap) - 1,
                     size,
                     AXI_BURST_WRAP
                     ));
    end
  end
  write_read_back(cmds, 1'b0);
  cmds.delete();

  // FIXED, every length, aligned and unaligned
  for (int size = 0; size <= 6; size++) begin
    for (int len = 0; len < 16; len += 3) begin
      cmds.push_back(make_cmd(
                     random_id(
                         64
                     ),
                     random_page() + AXI_ADDR_W'($urandom_range(
                         4095
                     )),
                     len,
                     size,
                     AXI_BURST_FIXED
                     ));
    end
  end
  write_read_back(cmds, 1'b1);
  cmds.delete();
endtask

task automatic test_narrow();
  axi_cmd_t cmds[$];
  logic [AXI_ADDR_W-1:0] page;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  u_axi.set_gaps(20, 20, 20, 30, 30);

  // unaligned starts at every size, partial strobes, overlapping reads of other shapes
  for (int round = 0; round < int'(rounds); round++) begin
    page = random_page();
    for (int size = 0; size <= 6; size++) begin
      cmds.push_back(make_cmd(
                     random_id(
                         8
                     ),
                     page + AXI_ADDR_W'($urandom_range(
                         4095
                     )),
                     $urandom_range(
                         40
                     ),
                     size,
                     AXI_BURST_INCR
                     ));
    end
    foreach (cmds[i]) u_axi.write_random(cmds[i], 1'b1);
    wait_idle();
    for (int i = 0; i < 12; i++) begin
      u_axi.push_ar(random_cmd(random_id(8), page, 8));
    end
    u_axi.push_ar(make_cmd(random_id(8), page, 63, 6, AXI_BURST_INCR));
    wait_idle();
    cmds.delete();
  end
endtask

task automatic test_errors();
  axi_cmd_t cmd;
  logic [AXI_ADDR_W-1:0] addr;
  u_axi.set_gaps(20, 20, 20, 30, 30);
  wait_init();
  for (int i = 0; i < 40; i++) begin
    addr = ($urandom_range(1) == 0) ? hole_addr() : range_addr();
    cmd = make_cmd(
        random_id(
            16
        ),
        addr,
        $urandom_range(
            7
        ),
        $urandom_range(
            6
        ),
        ($urandom_range(
            1) == 0) ? AXI_BURST_INCR : AXI_BURST_FIXED
    );
    if ($urandom_range(1) == 0) u_axi.write_random(cmd, $urandom_range(1));
    else u_axi.push_ar(cmd);

    // valid traffic between the errors
    addr = random_line();
    write_line(random_id(16), addr);
    if ($urandom_range(1) == 0) wait_idle();
    read_line(random_id(16), addr);
  end
  wait_idle();
endtask

task automatic test_exclusive();
  axi_cmd_t cmd;
  logic [AXI_ADDR_W-1:0] addr;
  for (int i = 0; i < 20; i++) begin
    addr = random_line();
    cmd = make_cmd(random_id(4), addr, $urandom_range(3), 6, AXI_BURST_INCR);
    cmd.lock = 1'b1;
    u_axi.push_ar(cmd);
    wait_idle();
    u_axi.write_random(cmd, 1'b0);
    wait_idle();
    cmd.lock = 1'b0;
    cmd.id   = random_id(4);
    u_axi.push_ar(cmd);
    wait_idle();
  end
endtask

task automatic random_traffic(int unsigned count, int unsigned ids, int unsigned pages,
                              int unsigned max_lines, int unsigned write_pct);
  logic [AXI_ADDR_W-1:0] hot[$];
  for (int i = 0; i < pages; i++) hot.push_back(random_page());
  for (int n = 0; n < count; n++) begin
    throttle(24);
    if ($urandom_range(9) == 0) begin
      issue_random(random_id(ids), random_page(), max_lines, write_pct);
    end else begin
      issue_random(random_id(ids), hot[$urandom_range(pages-1)], max_lines, write_pct);
    end
    if ($urandom_range(99) == 0) wait_idle();
  end
endtask

task automatic test_random();
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 1500;
  u_axi.set_gaps(10, 10, 10, 20, 20);
  random_traffic(count, 32, 4, 8, 50);
  wait_idle();
endtask

task automatic test_backpressure();
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 600;
  u_axi.set_gaps(50, 60, 50, 70, 70);
  random_traffic(count, 16, 3, 4, 50);
  wait_idle();
  u_axi.set_gaps(0, 0, 0, 90, 90);
  random_traffic(count / 2, 16, 3, 4, 50);
  wait_idle();
endtask

// 128 reads outstanding with R held, then released
task automatic test_rob_full();
  logic [AXI_ADDR_W-1:0] lines[$];
  longint accepted;
  for (int i = 0; i < 200; i++) begin
    lines.push_back(random_line());
    write_line(random_id(32), lines[i]);
  end
  wait_idle();
  u_axi.hold_r = 1'b1;
  foreach (lines[i]) read_line(random_id(32), lines[i]);
  wait_cycles(3000);
  accepted = u_axi.ar_sent;
  $display("rob_full: %0d single-line reads accepted with R held", accepted);
  if (accepted < ROB_DEPTH) begin
    test_fail($sformatf(
              "only %0d reads accepted with R held, expected at least %0d", accepted, ROB_DEPTH));
  end
  if (arready && arvalid) test_fail($sformatf("AR still accepted with the reorder buffer full"));
  u_axi.hold_r = 1'b0;
  wait_idle();

  // again with four-line bursts
  u_axi.hold_r = 1'b1;
  for (int i = 0; i < 48; i++) begin
    u_axi.push_ar(make_cmd(random_id(32), lines[i] & ~AXI_ADDR_W'(12'hfff), 3, 6, AXI_BURST_INCR));
  end
  wait_cycles(2000);
  u_axi.hold_r = 1'b0;
  wait_idle();
endtask

// many single-line writes ahead of their B, with reads competing
task automatic test_wdb_full();
  logic [AXI_ADDR_W-1:0] lines[$];
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  u_axi.set_gaps(0, 0, 0, 0, 80);
  for (int i = 0; i < 160; i++) lines.push_back(random_line());
  for (int round = 0; round < int'(rounds); round++) begin
    foreach (lines[i]) begin
      write_line(random_id(64), lines[i]);
      if (i % 2 == 0) read_line(random_id(64), lines[$urandom_range(lines.size()-1)]);
    end
    wait_idle();
  end

  // W data far ahead of AW
  u_axi.set_gaps(90, 0, 0, 0, 0);
  foreach (lines[i]) write_line(random_id(64), lines[i]);
  wait_idle();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  foreach (lines[i]) read_line(random_id(64), lines[i]);
  wait_idle();
  test_wdb_fill();
endtask

// writes held in the queues by a raised watermark, while row-miss reads keep both queues busy
task automatic test_wdb_fill();
  longint base;
  int unsigned bank;
  bit reads_done;
  bank = $urandom_range(NUM_BANKS - 1);
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_idle();
  reg_write(REG_SCHED_WM, 32'h0008_0864);
  reg_write(REG_SCHED_AGE, 32'h0000_0fff);

  // B comes when a write is queued, so earlier writes may still be on their way to the device
  wait_cycles(2000);
  base = u_sb.lines_written - (wr_count[0] + wr_count[1] - check_wr_count[0] - check_wr_count[1]) / 2;
  write_backlog_max = base;
  reads_done = 1'b0;
  fork
    begin
      for (int i = 0; i < 300; i++) begin
        while (u_axi.reads_open() >= 24) @(posedge clk);
        read_line(random_id(16), line_addr(i % 2, bank, $urandom_range((1 << ROW_BITS) - 1), 0));
        @(posedge clk);
      end
      reads_done = 1'b1;
    end
    begin
      wait_cycles(200);
      for (int i = 0; i < 96; i++) begin
        write_line(random_id(16), line_addr(
                   i % 2,
                   (bank + 1 + i % (NUM_BANKS - 1)) % NUM_BANKS,
                   $urandom_range(
                       (1 << ROW_BITS) - 1
                   ),
                   i % DATA_SLOTS
                   ));
      end
    end
  join
  wait_idle();
  reg_write(REG_SCHED_WM, 32'h0008_0818);
  reg_write(REG_SCHED_AGE, 32'h0000_0200);
  $display("wdb_full: at most %0d write lines held ahead of the device, first at cycle %0d",
           write_backlog_max - base, write_backlog_cycle);
  if (write_backlog_max - base < WDB_DEPTH) begin
    test_fail($sformatf(
              "write lines held peaked at %0d, expected the %0d of the write buffer",
              write_backlog_max - base,
              WDB_DEPTH
              ));
  end
endtask

// AW, then AR, then W made from the returned R data
task automatic test_copy_engine();
  logic [AXI_ADDR_W-1:0] source;
  logic [AXI_ADDR_W-1:0] target;
  axi_cmd_t read_cmd;
  axi_cmd_t write_cmd;
  axi_wbeat_t beat;
  longint sent;
  int unsigned beats;
  int unsigned lengths[] = '{0, 1, 3, 15, 63};
  foreach (lengths[l]) begin
    source = random_page();
    target = random_page();
    u_axi.write_random(make_cmd(16'h11, source, lengths[l], 6, AXI_BURST_INCR), 1'b0);
    wait_idle();
    write_cmd = make_cmd(16'h22, target, lengths[l], 6, AXI_BURST_INCR);
    read_cmd = make_cmd(16'h33, source, lengths[l], 6, AXI_BURST_INCR);
    sent = u_axi.aw_sent;
    u_axi.push_aw(write_cmd);
    while (u_axi.aw_sent == sent) @(posedge clk);
    u_axi.push_ar(read_cmd);
    beats = 0;
    while (beats <= read_cmd.len) begin
      @(posedge clk);
      if (rvalid && rready && rid == read_cmd.id) begin
        beat.data = rdata;
        beat.strb = '1;
        beat.last = (beats == read_cmd.len);
        u_axi.push_w(beat);
        beats++;
      end
    end
    wait_idle();
    read_cmd.id   = 16'h44;
    read_cmd.addr = target;
    u_axi.push_ar(read_cmd);
    wait_idle();
  end
endtask

// a read and a write to one line from different IDs at once
task automatic test_line_race();
  logic [AXI_ADDR_W-1:0] addr;
  axi_cmd_t cmd;
  u_axi.set_gaps(0, 0, 0, 10, 10);
  for (int i = 0; i < 150; i++) begin
    addr = random_line();
    cmd  = make_cmd(16'h100, addr, $urandom_range(3), 6, AXI_BURST_INCR);
    u_axi.write_random(cmd, 1'b0);
    wait_idle();
    cmd.id = 16'h200;
    u_axi.write_random(cmd, $urandom_range(1));
    wait_cycles($urandom_range(4));
    cmd.id = 16'h300;
    u_axi.push_ar(cmd);
    if ($urandom_range(1) == 0) begin
      cmd.id = 16'h400;
      u_axi.write_random(cmd, 1'b0);
      cmd.id = 16'h500;
      u_axi.push_ar(cmd);
    end
    wait_idle();
  end
endtask

// a read issued in the cycle after B must see the write
task automatic test_read_after_b();
  logic [AXI_ADDR_W-1:0] addr;
  axi_cmd_t cmd;
  u_axi.set_gaps(0, 0, 0, 0, 0);
  for (int i = 0; i < 100; i++) begin
    addr = random_line();
    cmd  = make_cmd(16'h7, addr, $urandom_range(2), 6, AXI_BURST_INCR);
    u_axi.write_random(cmd, $urandom_range(1));
    for (int j = 0; j < 6; j++) issue_random(random_id(8), addr & ~AXI_ADDR_W'(12'hfff), 2, 50);
    while (!(bvalid && bready && bid == cmd.id)) @(posedge clk);
    cmd.id = 16'h9;
    u_axi.push_ar(cmd);
    wait_idle();
  end
endtask

// resets
task automatic reset_and_first_access(int unsigned hold);
  logic [AXI_ADDR_W-1:0] addr;
  longint release_cycle;
  longint ar_cycle;
  addr = random_line();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  #($urandom_range(2000) * 1ps);
  rst_n = 1'b0;
  wait_cycles(2);
  u_axi.push_ar(make_cmd(16'h55, addr, 0, 6, AXI_BURST_INCR));
  write_line(16'h66, random_line());
  wait_cycles(hold);
  rst_n <= 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  while (!(arvalid && arready)) @(posedge clk);
  ar_cycle = cycle;
  $display("reset: first AR accepted %0d cycles after reset release", ar_cycle - release_cycle);
  if (ar_cycle - release_cycle > 1) begin
    test_fail($sformatf(
              "AR presented in the first cycle after reset waited %0d cycles",
              ar_cycle - release_cycle - 1
              ));
  end
endtask

task automatic test_reset_traffic();
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  for (int round = 0; round < int'(rounds); round++) begin
    fork
      begin
        u_axi.set_gaps(10, 10, 10, 30, 30);
        random_traffic(400, 16, 4, 6, 50);
      end
      begin
        wait_cycles($urandom_range(2500, 300));
      end
    join_any
    disable fork;
    reset_and_first_access($urandom_range(20, 2));
    u_axi.set_gaps(10, 10, 10, 30, 30);
    random_traffic(200, 16, 4, 6, 50);
    wait_idle();
  end
endtask

task automatic test_reset_low_power(bit self_refresh);
  u_axi.set_gaps(10, 10, 10, 20, 20);

  // rows stay open into the reset, so initialization must close them
  set_open_page();
  for (int i = 0; i < 8; i++) begin
    logic [AXI_ADDR_W-1:0] addr;
    addr = random_line();
    write_line(random_id(8), addr);
    read_line(random_id(8), addr);
  end
  wait_idle();
  rst_n = 1'b0;
  wait_cycles(2);
  if (self_refresh) begin
    g_dev[0].u_dev.enter_self_refresh();
    g_dev[1].u_dev.enter_self_refresh();
  end else begin
    g_dev[0].u_dev.enter_power_down();
    g_dev[1].u_dev.enter_power_down();
  end
  wait_cycles(10);
  rst_n <= 1'b1;

  // both pseudo channels must serve a request after the reset
  for (int pc = 0; pc < NUM_PC; pc++) begin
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
    write_line(16'h1, addr);
    read_line(16'h2, addr);
  end
  wait_idle();
  $display("reset_low_power: both pseudo channels answered after the reset");
  random_traffic(300, 16, 4, 4, 50);
  wait_idle();
endtask

int unsigned refresh_rate_changes = 0;
logic [3:0] refresh_codes_used = 4'b0001;

task automatic change_rate_until(longint stop);
  logic [1:0] code;
  while (cycle < stop) begin
    wait_cycles($urandom_range(20000, 500));
    #($urandom_range(2499) * 1ps);
    code = 2'($urandom());
    if (code != temp_rate) refresh_rate_changes++;
    temp_rate = code;
    set_device_rate(temp_rate);
    refresh_codes_used[code] = 1'b1;
  end
endtask

// refresh at every rate with the rate code changed at random times, first idle, then with traffic
task automatic test_refresh();
  int unsigned scale;
  longint cycles;
  longint stop;
  int unsigned idle_changes;
  if (!$value$plusargs("SCALE=%d", scale)) scale = 256;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
  g_dev[0].u_dev.set_retention_scale(scale);
  g_dev[1].u_dev.set_retention_scale(scale);
  change_rate_until(cycle + cycles / 2);
  idle_changes = refresh_rate_changes;
  $display("refresh: idle phase done at cycle %0d, %0d rate changes", cycle, idle_changes);
  stop = cycle + cycles / 2;
  fork
    change_rate_until(stop);
    while (cycle < stop) begin
      u_axi.set_gaps(30, 30, 30, 10, 10);
      issue_random(random_id(16), random_page(), 2, 50);
      throttle(4);
      wait_cycles($urandom_range(40));
    end
  join
  $display("refresh: %0d rate changes under traffic, codes used %b",
           refresh_rate_changes - idle_changes, refresh_codes_used);
  if (idle_changes == 0 || refresh_rate_changes == idle_changes) begin
    test_fail("refresh: a phase ran with no change of the rate code");
  end
  temp_rate = 2'd0;
  set_device_rate(temp_rate);
  wait_idle();
endtask

task automatic test_refresh_all_bank();
  set_all_bank_refresh();
  test_refresh();
endtask

// performance
task automatic measure_stream(int unsigned bursts, int unsigned ids, int unsigned r_stall,
                              output real percent, output real ready_percent);
  longint total;
  longint start_beats;
  longint start_cycle;
  longint ready_cycles;
  longint stop_beats;
  u_axi.set_gaps(0, 0, 0, r_stall, 0);
  wait_init();
  total = longint'(bursts) * 64;
  start_beats = r_beats;
  for (int i = 0; i < bursts; i++) begin
    u_axi.push_ar(make_cmd(AXI_ID_W'(i % ids), AXI_ADDR_W'(i) << 12, 63, 6, AXI_BURST_INCR));
  end
  while (r_beats - start_beats < total / 10) @(posedge clk);
  start_cycle  = cycle;
  stop_beats   = r_beats;
  ready_cycles = 0;
  while (r_beats - start_beats < total * 9 / 10) begin
    @(posedge clk);
    if (rready) ready_cycles++;
  end
  percent = 100.0 * real'(r_beats - stop_beats) / real'(cycle - start_cycle);
  ready_percent = 100.0 * real'(r_beats - stop_beats) / real'(ready_cycles);
  wait_idle();
endtask

// targets of the budgets; a check burst per four lines bounds the stream at 8/9 of the slots
localparam real SEQ_TARGET_PERCENT = 88.0;
localparam real SEQ_BOUND_PERCENT = 800.0 / 9.0;
localparam real RANDOM_TARGET_PERCENT = 90.0;
localparam int LATENCY_TARGET = 14;

task automatic test_perf_seq();
  real percent;
  real ready_percent;
  measure_stream(128, 8, 0, percent, ready_percent);
  figure("seq_read_bw", percent, "%", ">=88");
  figure("seq_read_bw_of_check_burst_bound", 100.0 * percent / SEQ_BOUND_PERCENT, "%", "none");
  if (percent < SEQ_TARGET_PERCENT) begin
    test_fail($sformatf(
              "sequential reads reach %0.1f %% of 64 bytes per cycle, target %0.1f %%",
              percent,
              SEQ_TARGET_PERCENT
              ));
  end
endtask

task automatic test_dr1();
  real percent;
  real ready_percent;
  measure_stream(64, 8, 30, percent, ready_percent);
  figure("dr1_seq_read_bw_r_backpressure", ready_percent, "%_of_ready_cycles", "none");
endtask

task automatic test_dr13();
  real percent;
  real ready_percent;
  measure_stream(32, 1, 0, percent, ready_percent);
  figure("dr13_single_id_seq_read_bw", percent, "%", ">=88");
endtask

task automatic measure_random(int unsigned lines, output real percent);
  longint start_lines;
  longint start_cycle;
  longint window_lines;
  real bound;
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_init();
  bound = 2.0 * 4.0 / real'(TIMING_DEFAULT.tfaw);
  start_lines = r_beats;
  for (int i = 0; i < lines; i++) read_line(random_id(64), random_line());
  while (r_beats - start_lines < lines / 10) @(posedge clk);
  start_cycle  = cycle;
  window_lines = r_beats;
  while (r_beats - start_lines < lines * 9 / 10) @(posedge clk);
  percent = 100.0 * real'(r_beats - window_lines) / real'(cycle - start_cycle) / bound;
  wait_idle();
endtask

task automatic test_perf_rand();
  real percent;
  measure_random(4000, percent);
  figure("random_read_tfaw", percent, "%_of_tfaw_bound", ">=90");
  if (percent < RANDOM_TARGET_PERCENT) begin
    test_fail($sformatf(
              "random reads reach %0.1f %% of the tFAW bound, target %0.1f %%",
              percent,
              RANDOM_TARGET_PERCENT
              ));
  end
endtask

task automatic test_dr12();
  real percent;
  if (NUM_BANKS != 32) test_fail($sformatf("dr12 runs at NUM_BANKS 32"));
  set_all_bank_refresh();
  measure_random(4000, percent);
  figure("dr12_random_read_tfaw_32_banks_all_bank_refresh", percent, "%_of_tfaw_bound", "none");
endtask

// reads of an open row, issued with the controller idle: slot 0 opens the row, then either the
// other slots of cached check groups or the first slot of each new group are read, and only
// reads with no ACT and with the wanted check-burst access count
task automatic measure_latency(bit check_cached, output int worst, output int reads);
  logic [AXI_ADDR_W-1:0] addr;
  longint ar_cycle;
  longint acts;
  longint fills;
  int latency;
  int unsigned bank;
  int unsigned row;
  int unsigned slots[$];
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_init();
  set_open_page();
  bank = $urandom_range(NUM_BANKS - 1);
  row  = $urandom_range((1 << ROW_BITS) - 1);
  if (check_cached) slots = '{1, 2, 3, 5, 6, 7, 9, 10, 11};
  else slots = '{4, 8, 12, 16, 20, 24};
  if (check_cached) begin
    for (int slot = 4; slot < 12; slot += 4) begin
      read_line(16'h1, line_addr(0, bank, row, slot));
    end
  end
  read_line(16'h1, line_addr(0, bank, row, 0));
  wait_idle();
  worst = -1;
  reads = 0;
  foreach (slots[i]) begin
    addr  = line_addr(0, bank, row, slots[i]);
    acts  = act_count[0];
    fills = check_rd_count[0];
    read_line(16'h1, addr);
    while (!(arvalid && arready)) @(posedge clk);
    ar_cycle = cycle;
    while (!(rvalid && rready)) @(posedge clk);
    latency = int'(cycle - ar_cycle) - TIMING_DEFAULT.rl;
    $display("latency: slot %0d %0d cycles plus RL, %0d ACTs, %0d check-burst reads", slots[i],
             latency, act_count[0] - acts, check_rd_count[0] - fills);
    if (act_count[0] == acts && (check_rd_count[0] == fills) == check_cached) begin
      reads++;
      if (latency > worst) worst = latency;
    end
    wait_idle();
    wait_cycles(2);
  end
endtask

task automatic perf_latency_case(bit check_cached, string name);
  int worst;
  int reads;
  measure_latency(check_cached, worst, reads);
  if (reads == 0) begin
    test_fail(
        $sformatf(
        "no idle row-hit read %s its check burst in the cache", check_cached ? "found" : "missed"));
    return;
  end
  figure(name, real'(worst), "cycles_plus_RL", "<=14");
  if (worst > LATENCY_TARGET) begin
    test_fail($sformatf("idle row-hit read takes RL + %0d, target RL + %0d", worst, LATENCY_TARGET
              ));
  end
endtask

task automatic test_perf_latency();
  perf_latency_case(1'b1, "idle_row_hit_latency");
endtask

task automatic test_perf_latency_check_miss();
  perf_latency_case(1'b0, "idle_row_hit_latency_check_burst_missing");
endtask

task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  bit slverr;
  u_apb.write(addr, data, slverr);
  if (slverr) test_fail($sformatf("apb write %h answered with an error", addr));
endtask

task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, string name,
                          bit error = 1'b0, bit now = 1'b0);
  logic [31:0] data;
  bit slverr;
  u_apb.read(addr, data, slverr, now);
  if (slverr !== error || data !== expected) begin
    test_fail(
        $sformatf(
        "register %s at %h reads %h (error %0b), expected %h", name, addr, data, slverr, expected));
  end
endtask

task automatic set_all_bank_refresh();
  reg_write(REG_REF_CTRL, 32'h0008_0800);
  reg_expect(REG_REF_CTRL, 32'h0008_0800, "REF_CTRL");
endtask

task automatic test_regs();
  logic [31:0] params;
  bit slverr;
  params = NUM_BANKS | (ROW_BITS << 8) | (QUEUE_DEPTH << 16) | (NUM_PC << 24);

  // reset values
  reg_expect(REG_ID, 32'h4842_4d43, "ID");
  reg_expect(REG_VERSION, 32'h0000_0300, "VERSION");
  reg_expect(REG_PARAMS, params, "PARAMS");
  reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  reg_expect(REG_TIM0, 32'h1811_080c, "TIM0");
  reg_expect(REG_TIM0 + 4, 32'h0414_0404, "TIM1");
  reg_expect(REG_TIM0 + 8, 32'h0101_0308, "TIM2");
  reg_expect(REG_TIM0 + 12, 32'h0403_0807, "TIM3");
  reg_expect(REG_TIM0 + 16, 32'h0024_0048, "TIM4");
  reg_expect(REG_TIM0 + 20, 32'h0000_061a, "TIM5");
  reg_expect(REG_TIM0 + 24, 32'h0002_0203, "TIM6");
  reg_expect(REG_TIM0 + 28, 32'h0000_004c, "TIM7");
  reg_expect(REG_TIM_COMMIT, 32'h0, "TIM_COMMIT");
  reg_expect(REG_REF_CTRL, 32'h0008_0801, "REF_CTRL");
  reg_expect(REG_SCHED_AGE, 32'h0000_0200, "SCHED_AGE");
  reg_expect(REG_SCHED_PAGE, 32'h8100_0008, "SCHED_PAGE");
  if (NUM_BANKS == 16 && ROW_BITS == 14) begin
    reg_expect(REG_MAP_BANK0, 32'h0605_0403, "MAP_BANK0");
    reg_expect(REG_MAP_SLOT0, 32'h1615_0201, "MAP_SLOT0");
  end

  // write and read back
  reg_write(REG_IRQ_ENABLE, 32'h0000_000f);
  reg_expect(REG_IRQ_ENABLE, 32'h0000_000f, "IRQ_ENABLE");
  reg_write(REG_SCHED_AGE, 32'h0000_0123);
  reg_expect(REG_SCHED_AGE, 32'h0000_0123, "SCHED_AGE");
  reg_write(REG_SCHED_AGE, 32'h0000_0200);
  u_apb.write(REG_SCHED_AGE, 32'h0000_0fab, slverr, 4'b0001);
  reg_expect(REG_SCHED_AGE, 32'h0000_02ab, "SCHED_AGE after a byte write");
  reg_write(REG_SCHED_AGE, 32'h0000_0200);

  // no register there, and a misaligned address
  reg_expect(REG_EMPTY, 32'h0, "empty address", 1'b1);
  reg_expect(REG_SCHED_AGE + 2, 32'h0, "misaligned address", 1'b1);
  u_apb.write(REG_EMPTY, 32'hffff_ffff, slverr);
  if (!slverr) test_fail("write to an empty address answered without an error");
  wait_idle();
  wait_init();
  reg_expect(REG_STATUS, 32'h0000_0001, "STATUS after initialization");

  // a reset restores the reset values, and a transfer may start in the first cycle after it
  reg_write(REG_IRQ_ENABLE, 32'h0000_0005);
  apply_reset(5);
  reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE in the first cycle after reset", 1'b0, 1'b1);
  reg_expect(REG_REF_CTRL, 32'h0008_0801, "REF_CTRL after reset");
  test_smoke();
endtask

// keeps rows open so that an idle read can hit
task automatic set_open_page();
  reg_write(REG_SCHED_PAGE, 32'h03ff_03ff);
  reg_expect(REG_SCHED_PAGE, 32'h03ff_03ff, "SCHED_PAGE");
endtask

// the scoreboard must catch a line corrupted behind the controller
task automatic test_scoreboard_selfcheck();
  int unsigned bank;
  int unsigned row;
  int unsigned slot;
  int errors_seen;
  logic [AXI_ADDR_W-1:0] addr;
  wait_init();
  bank = $urandom_range(NUM_BANKS - 1);
  row  = $urandom_range((1 << ROW_BITS) - 1);
  slot = $urandom_range(DATA_SLOTS - 1);
  addr = line_addr(1, bank, row, slot);
  write_line(16'h1, addr);
  wait_idle();
  wait_cycles(500);
  g_dev[1].u_dev.poke_burst(bank, row, 2 * slot + 1, ~g_dev[1].u_dev.peek_burst(
                            bank, row, 2 * slot + 1));
  u_sb.expect_errors = 1'b1;
  read_line(16'h2, addr);
  wait_idle();
  u_sb.expect_errors = 1'b0;
  errors_seen = u_sb.errors;
  if (errors_seen != 1) begin
    test_fail($sformatf(
              "a corrupted line gave %0d scoreboard errors, expected exactly 1", errors_seen));
  end else begin
    $display("selfcheck: the corrupted line was reported as expected");
    u_sb.errors = 0;
  end
endtask

`include "bhm_order_tests.svh"
`include "bhm_config_tests.svh"

task automatic run_test(string name);
  case (name)
    // verilog_format: off
    "smoke": fork begin test_random_start(); test_smoke(); end join
    "bursts": fork begin test_random_start(); test_bursts(); end join
    "narrow": fork begin test_random_start(); test_narrow(); end join
    "errors": fork begin test_random_start(); test_errors(); end join
    "exclusive": fork begin test_random_start(); test_exclusive(); end join
    "random": fork begin test_random_start(); test_random(); end join
    "backpressure": fork begin test_random_start(); test_backpressure(); end join
    "rob_full": fork begin test_random_start(); test_rob_full(); end join
    "wdb_full": fork begin test_random_start(); test_wdb_full(); end join
    "wdb_fill": fork begin test_random_start(); test_wdb_fill(); end join
    "copy_engine": fork begin test_random_start(); test_copy_engine(); end join
    "line_race": fork begin test_random_start(); test_line_race(); end join
    "read_after_b": fork begin test_random_start(); test_read_after_b(); end join
    "reset_traffic": fork begin test_random_start(); test_reset_traffic(); end join
    "reset_self_refresh": fork begin test_random_start(); test_reset_low_power(1'b1); end join
    "reset_power_down": fork begin test_random_start(); test_reset_low_power(1'b0); end join
    "refresh": fork begin test_random_start(); test_refresh(); end join
    "refresh_all_bank": fork begin test_random_start(); test_refresh_all_bank(); end join
    "regs": fork begin test_random_start(); test_regs(); end join
    "scoreboard_selfcheck": fork begin test_random_start(); test_scoreboard_selfcheck(); end join
    "perf_seq": fork begin test_random_start(); test_perf_seq(); end join
    "perf_rand": fork begin test_random_start(); test_perf_rand(); end join
    "perf_latency": fork begin test_random_start(); test_perf_latency(); end join
    "perf_latency_check_miss": fork begin test_random_start(); test_perf_latency_check_miss(); end join
    "dr1": fork begin test_random_start(); test_dr1(); end join
    "dr12": fork begin test_random_start(); test_dr12(); end join
    "dr13": fork begin test_random_start(); test_dr13(); end join
    // verilog_format: on
    default: begin
      bit found;
      run_order_test(name, found);
      if (!found) run_config_test(name, found);
      if (!found) run_replay_test(name, found);
      if (!found) run_power_test(name, found);
      if (!found) test_fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
