// a long busy refresh stops one pseudo channel while traffic runs on both

// the free channel keeps at least this share of its unheld column commands during the hold; the
// rest allows for the reorder-buffer entries and write-buffer slots that the held lines occupy and
// for refreshes and turnarounds falling differently in the two windows
localparam real HOLD_FREE_SHARE = 0.75;
localparam longint HOLD_SETTLE = 400;
localparam longint HOLD_TAIL = 200;
localparam int unsigned HOLD_OPEN_WRITES = 8;
localparam int unsigned HOLD_HOT_ROWS = 4;
localparam longint HOLD_B_BOUND = 2000;
localparam logic [7:0] HOLD_ID_BASE = 8'h40;

// all-bank refresh, so that a busy REF stops its whole lane; the lane is left idle to pull one in
task automatic hold_setup(int unsigned busy_cycles);
  int unsigned postpone;
  set_all_bank_refresh();
  if ($value$plusargs("POSTPONE=%d", postpone)) begin
    reg_write(REG_REF_CTRL, 32'(postpone) << 8);
    set_device_postpone(postpone);
  end
  reg_write(REG_REF_LIMIT, {16'(busy_cycles), 16'd400});
  g_dev[0].u_dev.set_busy_limit(busy_cycles);
  g_dev[1].u_dev.set_busy_limit(busy_cycles);
endtask

// commands seen on each lane
longint hold_row_cmds[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) hold_row_cmds[pc] = 0;
end

always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (rst_n && phy_row_cmd[pc].op != ROW_NOP) hold_row_cmds[pc] <= hold_row_cmds[pc] + 1;
  end
end

function automatic longint hold_col_cmds(int unsigned pc);
  return rd_count[pc] + wr_count[pc];
endfunction

// the next REF on a lane, after its busy extension was armed
task automatic hold_wait_ref(int unsigned pc, output longint ref_cycle);
  longint start;
  start = cycle;
  ref_cycle = -1;
  while (cycle - start < 3 * longint'(TIMING_DEFAULT.trefi)) begin
    @(posedge clk);
    if (phy_row_cmd[pc].op == ROW_REF) begin
      ref_cycle = cycle;
      return;
    end
  end
  test_fail($sformatf("hold: no REF on pc%0d in %0d cycles", pc, cycle - start));
endtask

// Both lanes drain and pay or pull in their refreshes, so that a hold starts with nothing owed on
// either. The free lane must settle too, because it would otherwise carry into the held window the
// refreshes it postponed under load in the unheld one and pay them there.
task automatic hold_wait_quiet();
  longint start;
  longint last_ref;
  start = cycle;
  wait_idle();
  last_ref = cycle;
  while (cycle - last_ref < 300 && cycle - start < 3 * longint'(TIMING_DEFAULT.trefi)) begin
    @(posedge clk);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_row_cmd[pc].op == ROW_REF) last_ref = cycle;
    end
  end
  if (cycle - last_ref < 300) test_fail("hold: the lanes did not settle");
endtask

// stream ids carry their channel in bit 7, so R of one channel never waits behind the other
function automatic logic [AXI_ID_W-1:0] hold_stream_id(int unsigned pc);
  return {HOLD_ID_BASE, 8'(pc << 7 | $urandom_range(7))};
endfunction

longint hold_lines_returned[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) hold_lines_returned[pc] = 0;
end

longint hold_lines_accepted[NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) hold_lines_accepted[pc] = 0;
end

always @(posedge clk) begin
  if (rst_n && rvalid && rready && rlast && rid[15:8] == HOLD_ID_BASE) begin
    hold_lines_returned[rid[7]] <= hold_lines_returned[rid[7]] + 1;
  end
  if (rst_n && arvalid && arready && arid[15:8] == HOLD_ID_BASE) begin
    hold_lines_accepted[arid[7]]++;
  end
  if (rst_n && awvalid && awready && awid[15:8] == HOLD_ID_BASE) begin
    hold_lines_accepted[awid[7]]++;
  end
end

// single-line traffic per channel; the capped channel gets full-line writes only, so that its
// open writes can be counted from its data bursts, and only while its queue is less than half
// full, so that the line left waiting behind a full queue is a read, which holds back neither W
// nor a B
bit hold_stream_on = 1'b0;
bit hold_stream_done = 1'b0;
bit hold_stream_paused = 1'b0;
int unsigned hold_capped;
longint hold_reads_pushed[NUM_PC];
longint hold_writes_pushed[NUM_PC];
longint hold_data_base[NUM_PC];
longint hold_returned_base[NUM_PC];
int unsigned hold_banks[NUM_PC][HOLD_HOT_ROWS];
int unsigned hold_rows[NUM_PC][HOLD_HOT_ROWS];
int unsigned hold_write_walk;
logic [AXI_ADDR_W-1:0] hold_fresh_lines[$];

function automatic longint hold_open_writes(int unsigned pc);
  return hold_writes_pushed[pc] - (data_wr_count[pc] - hold_data_base[pc]) / 2;
endfunction

function automatic longint hold_open_lines(int unsigned pc);
  return hold_reads_pushed[pc] - (hold_lines_returned[pc] - hold_returned_base[pc]) +
      hold_open_writes(pc);
endfunction

function automatic logic [AXI_ADDR_W-1:0] hold_hot_line(int unsigned pc);
  int unsigned pick;
  pick = $urandom_range(HOLD_HOT_ROWS - 1);
  return line_addr(pc, hold_banks[pc][pick], hold_rows[pc][pick], $urandom_range(DATA_SLOTS - 1));
endfunction

// every write of the capped channel goes to a line of its own
function automatic logic [AXI_ADDR_W-1:0] hold_fresh_line(int unsigned pc);
  int unsigned step;
  step = hold_write_walk++;
  return line_addr(
      pc,
      hold_banks[pc][0] ^ 1,
      (hold_rows[pc][0] + 1 + step / DATA_SLOTS) % (1 << ROW_BITS),
      step % DATA_SLOTS
  );
endfunction

function automatic void hold_issue(int unsigned pc);
  logic [AXI_ADDR_W-1:0] addr;
  int unsigned size;
  int unsigned kind;
  logic [AXI_ID_W-1:0] id;
  bit room;
  id   = hold_stream_id(pc);
  kind = $urandom_range(9);
  if (pc == hold_capped) begin
    room = hold_open_writes(pc) < HOLD_OPEN_WRITES && hold_open_lines(pc) < QUEUE_DEPTH / 2;
    if (kind < 5 && room) begin
      addr = hold_fresh_line(pc);
      write_line(id, addr);
      hold_fresh_lines.push_back(addr);
      hold_writes_pushed[pc]++;
    end else begin
      read_line(id, hold_hot_line(pc));
      hold_reads_pushed[pc]++;
    end
    return;
  end
  addr = hold_hot_line(pc);
  size = $urandom_range(6, 3);
  case (kind)
    0, 1, 2: read_line(id, addr);
    3: u_axi.push_ar(make_cmd(id, addr, (LINE_BYTES >> size) - 1, size, AXI_BURST_INCR));
    4, 5, 6: write_line(id, addr);
    7: u_axi.write_random(make_cmd(id, addr, (LINE_BYTES >> size) - 1, size, AXI_BURST_INCR), 1'b0);
    default: u_axi.write_random(make_cmd(id, addr, 0, 6, AXI_BURST_INCR), 1'b1);
  endcase
endfunction

task automatic hold_stream();
  int unsigned pc;
  bit full;
  while (hold_stream_on) begin
    if (hold_stream_paused) begin
      @(posedge clk);
      continue;
    end
    throttle(12);
    pc   = $urandom_range(1);
    full = hold_open_lines(hold_capped) >= longint'(QUEUE_DEPTH) + 1;
    if (pc == hold_capped && full) pc = 1 - pc;
    hold_issue(pc);
  end
  hold_stream_done = 1'b1;
endtask

task automatic hold_stream_start(int unsigned capped);
  hold_capped = capped;
  hold_write_walk = 0;
  hold_fresh_lines.delete();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    hold_reads_pushed[pc] = 0;
    hold_writes_pushed[pc] = 0;
    hold_data_base[pc] = data_wr_count[pc];
    hold_returned_base[pc] = hold_lines_returned[pc];
    for (int i = 0; i < HOLD_HOT_ROWS; i++) begin
      hold_banks[pc][i] = $urandom_range(NUM_BANKS - 1);
      hold_rows[pc][i]  = $urandom_range((1 << ROW_BITS) - 1);
    end
  end
  hold_stream_on   = 1'b1;
  hold_stream_done = 1'b0;
  fork
    hold_stream();
  join_none
endtask

task automatic hold_stream_stop();
  hold_stream_on = 1'b0;
  while (!hold_stream_done) @(posedge clk);
endtask

// column commands of the free lane over a window, and commands and open lines of the held one
task automatic hold_window(string label, int unsigned free, int unsigned held, longint length,
                           output longint free_cols, output longint held_cmds,
                           output longint accepted_max);
  longint free_reads;
  longint free_writes;
  longint held_start;
  longint open_max;
  longint accepted;
  longint stop;
  free_reads = rd_count[free];
  free_writes = wr_count[free];
  held_start = hold_col_cmds(held) + hold_row_cmds[held];
  open_max = 0;
  accepted_max = 0;
  stop = cycle + length;
  while (cycle < stop) begin
    @(posedge clk);
    accepted = hold_lines_accepted[held] - (hold_lines_returned[held] - hold_returned_base[held]) -
        (data_wr_count[held] - hold_data_base[held]) / 2;
    if (hold_open_lines(held) > open_max) open_max = hold_open_lines(held);
    if (accepted > accepted_max) accepted_max = accepted;
  end
  free_reads  = rd_count[free] - free_reads;
  free_writes = wr_count[free] - free_writes;
  free_cols   = free_reads + free_writes;
  held_cmds   = hold_col_cmds(held) + hold_row_cmds[held] - held_start;
  $display(
      "hold_free_channel: %s, %0d cycles: pc%0d %0d column commands (%0d RD, %0d WR), pc%0d %0d commands, at most %0d lines open and %0d accepted",
      label, length, free, free_cols, free_reads, free_writes, held, held_cmds, open_max,
      accepted_max);
endtask

// the free channel's column commands during a long hold of the other, against an unheld window
// of the same traffic and length
task automatic test_hold_free_channel(bit perf);
  longint window;
  longint hold;
  longint ref_cycle;
  longint free_unheld;
  longint free_held;
  longint held_unheld;
  longint held_cmds;
  longint accepted_unheld;
  longint accepted_held;
  int unsigned free;
  int unsigned held;
  logic [31:0] stat;
  real share;
  if (!$value$plusargs("WINDOW=%d", window)) window = perf ? 8000 : 3500;
  hold = window + HOLD_SETTLE + HOLD_TAIL;
  held = $urandom_range(1);
  if ($value$plusargs("HELD=%d", held)) held = held % NUM_PC;
  free = 1 - held;
  hold_setup(int'(hold) + 1000);
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  hold_stream_start(held);
  wait_cycles(1000);
  hold_window("unheld", free, held, window, free_unheld, held_unheld, accepted_unheld);

  // the next REF of the held lane is held busy, once both lanes have settled
  hold_stream_paused = 1'b1;
  hold_wait_quiet();
  device_extend_busy(held, int'(hold));
  hold_wait_ref(held, ref_cycle);
  hold_stream_paused = 1'b0;
  if (ref_cycle < 0) begin
    hold_stream_stop();
    return;
  end
  $display("hold_free_channel: pc%0d held by busy from cycle %0d for %0d cycles", held, ref_cycle,
           hold);
  while (cycle < ref_cycle + HOLD_SETTLE) @(posedge clk);
  hold_window("held", free, held, window, free_held, held_cmds, accepted_held);
  reg_read(ref_stat(held, 0), stat);
  $display("hold_free_channel: pc%0d owes %0d refreshes near the end of the hold", held, stat[4:0]);
  hold_stream_stop();

  // the held lane's writes read back
  wait_idle();
  foreach (hold_fresh_lines[i]) read_line(hold_stream_id(held), hold_fresh_lines[i]);

  if (held_cmds != 0) begin
    test_fail(
        $sformatf(
        "hold_free_channel: pc%0d issued %0d commands during its busy refresh", held, held_cmds));
  end
  if (accepted_held < longint'(QUEUE_DEPTH) + 1) begin
    test_fail($sformatf(
              "hold_free_channel: at most %0d lines were accepted for the held pc%0d, its queue never filled",
              accepted_held,
              held
              ));
  end
  if (free_unheld == 0) begin
    test_fail("hold_free_channel: no column command on the free channel in the unheld window");
    return;
  end
  share = real'(free_held) / real'(free_unheld);
  $display("hold_free_channel: the free channel kept %0.1f %% of its unheld column commands",
           100.0 * share);
  if (perf) begin
    figure("hold_free_channel_bw", 100.0 * real'(free_held) / real'(window), "%_of_column_slots",
           "none");
    figure("hold_free_channel_of_unheld", 100.0 * share, "%", ">=75");
  end
  if (share < HOLD_FREE_SHARE) begin
    test_fail($sformatf(
              "hold_free_channel: pc%0d issued %0d column commands while pc%0d was held, %0.1f %% of the %0d unheld, below %0.0f %%",
              free,
              free_held,
              held,
              100.0 * share,
              free_unheld,
              100.0 * HOLD_FREE_SHARE
              ));
  end
endtask

// per-id order of B and R, and each exactly once
bit hold_watch = 1'b0;
logic [1:0] hold_b_expect[logic [AXI_ID_W-1:0]][$];
longint hold_aw_cycle[logic [AXI_ID_W-1:0]][$];
int unsigned hold_r_expect[logic [AXI_ID_W-1:0]][$];
longint hold_b_latency_max = 0;
longint hold_straddles = 0;
longint hold_straddles_held = 0;
longint hold_ar_lines = 0;
longint hold_until = -1;
longint hold_lane_lines[NUM_PC];
bit hold_empty_writes[logic [AXI_ID_W+AXI_ADDR_W-1:0]];

function automatic logic [1:0] hold_expected_resp(axi_cmd_t cmd);
  longint unsigned key;
  for (int unsigned beat = 0; beat <= cmd.len; beat++) begin
    if (u_sb.u_mem.decode(cfg_map, line_of(beat_addr(cmd, beat)), key) != LINE_OK) begin
      return AXI_RESP_DECERR;
    end
  end
  return AXI_RESP_OKAY;
endfunction

function automatic bit hold_straddles_lanes(axi_cmd_t cmd);
  logic [AXI_ADDR_W-1:0] first;
  first = beat_addr(cmd, 0);
  for (int unsigned beat = 1; beat <= cmd.len; beat++) begin
    if (beat_addr(cmd, beat) [LINE_OFFSET_W] != first[LINE_OFFSET_W]) return 1'b1;
  end
  return 1'b0;
endfunction

// lines of a burst that enter a queue, per lane, under the reset map; narrow writes and empty
// writes are left out because their lines may be empty
function automatic void hold_count_lines(axi_cmd_t cmd, bit write);
  logic [AXI_ADDR_W-1:0] addr;
  longint unsigned key;
  if (write && (cmd.size != 3'd6 || hold_empty_writes.exists({cmd.id, cmd.addr}))) return;
  for (int unsigned beat = 0; beat <= cmd.len; beat++) begin
    if (!segment_ends(cmd, beat)) continue;
    addr = beat_addr(cmd, beat);
    if (u_sb.u_mem.decode(cfg_map, line_of(addr), key) == LINE_OK) begin
      hold_lane_lines[addr[LINE_OFFSET_W]]++;
    end
  end
endfunction

always @(posedge clk) begin
  axi_cmd_t cmd;
  if (rst_n && hold_watch) begin
    if (awvalid && awready) begin
      cmd = '{awid, awaddr, awlen, awsize, awburst, awlock};
      hold_b_expect[awid].push_back(hold_expected_resp(cmd));
      hold_aw_cycle[awid].push_back(cycle);
      if (hold_straddles_lanes(cmd)) begin
        hold_straddles++;
        if (cycle < hold_until) hold_straddles_held++;
      end
      if (cycle < hold_until) hold_count_lines(cmd, 1'b1);
      hold_empty_writes.delete({awid, awaddr});
    end
    if (arvalid && arready) begin
      cmd = '{arid, araddr, arlen, arsize, arburst, arlock};
      hold_r_expect[arid].push_back(int'(arlen) + 1);
      hold_ar_lines += longint'(arlen) + 1;
      if (hold_straddles_lanes(cmd)) begin
        hold_straddles++;
        if (cycle < hold_until) hold_straddles_held++;
      end
      if (cycle < hold_until) hold_count_lines(cmd, 1'b0);
    end
    if (bvalid && bready) begin
      if (!hold_b_expect.exists(bid) || hold_b_expect[bid].size() == 0) begin
        test_fail($sformatf("hold: B id %h at cycle %0d with no write open", bid, cycle));
      end else begin
        if (bresp != hold_b_expect[bid][0]) begin
          test_fail($sformatf(
                    "hold: B id %h resp %0d at cycle %0d, AW order needs %0d",
                    bid,
                    bresp,
                    cycle,
                    hold_b_expect[bid][0]
                    ));
        end
        if (cycle - hold_aw_cycle[bid][0] > hold_b_latency_max) begin
          hold_b_latency_max = cycle - hold_aw_cycle[bid][0];
        end
        void'(hold_b_expect[bid].pop_front());
        void'(hold_aw_cycle[bid].pop_front());
      end
    end
    if (rvalid && rready) begin
      if (!hold_r_expect.exists(rid) || hold_r_expect[rid].size() == 0) begin
        test_fail($sformatf("hold: R id %h at cycle %0d with no read open", rid, cycle));
      end else begin
        hold_r_expect[rid][0]--;
        if (rlast != (hold_r_expect[rid][0] == 0)) begin
          test_fail($sformatf(
                    "hold: R id %h rlast %0b at cycle %0d with %0d beats left",
                    rid,
                    rlast,
                    cycle,
                    hold_r_expect[rid][0]
                    ));
        end
        if (hold_r_expect[rid][0] == 0) void'(hold_r_expect[rid].pop_front());
      end
    end
  end
end

function automatic void hold_watch_start();
  hold_b_expect.delete();
  hold_aw_cycle.delete();
  hold_r_expect.delete();
  hold_b_latency_max = 0;
  hold_straddles = 0;
  hold_straddles_held = 0;
  hold_ar_lines = 0;
  hold_until = -1;
  hold_empty_writes.delete();
  for (int pc = 0; pc < NUM_PC; pc++) hold_lane_lines[pc] = 0;
  hold_watch = 1'b1;
endfunction

function automatic void hold_watch_end(string name);
  int unsigned open_writes;
  int unsigned open_reads;
  hold_watch  = 1'b0;
  open_writes = 0;
  open_reads  = 0;
  foreach (hold_b_expect[id]) open_writes += hold_b_expect[id].size();
  foreach (hold_r_expect[id]) open_reads += hold_r_expect[id].size();
  if (open_writes != 0)
    test_fail($sformatf("%s: %0d write bursts never answered", name, open_writes));
  if (open_reads != 0)
    test_fail($sformatf("%s: %0d read bursts never completed", name, open_reads));
endfunction

// bursts over a few pages, most of them INCR runs of whole lines that cross both lanes; whole
// pages of holes or out of range answer DECERR, and empty writes OKAY, which marks B order per id
function automatic void hold_order_burst(logic [AXI_ADDR_W-1:0] pages[$]);
  axi_cmd_t cmd;
  logic [AXI_ID_W-1:0] id;
  logic [AXI_ADDR_W-1:0] page;
  logic [AXI_ADDR_W-1:0] dropped;
  logic [AXI_DATA_W-1:0] data[$];
  logic [AXI_STRB_W-1:0] strb[$];
  int unsigned kind;
  id = random_id(4);
  page = pages[$urandom_range(pages.size()-1)];
  dropped = ($urandom_range(1) == 0) ? hole_addr() : range_addr();
  kind = $urandom_range(19);
  if (kind < 2) page = dropped & ~AXI_ADDR_W'(12'hfff);
  cmd = make_cmd(id, page + AXI_ADDR_W'($urandom_range(4095)), $urandom_range(15, kind > 5), 6,
                 AXI_BURST_INCR);
  case (kind)
    0: u_axi.write_random(cmd, 1'b0);
    1: u_axi.push_ar(cmd);
    2: begin
      for (int n = 0; n <= cmd.len; n++) begin
        data.push_back(random_data());
        strb.push_back('0);
      end
      hold_empty_writes[{cmd.id, cmd.addr}] = 1'b1;
      u_axi.write_burst(cmd, data, strb);
    end
    3, 4, 5: issue_random(id, page, 16, 50);
    6, 7, 8, 9, 10, 11: u_axi.write_random(cmd, $urandom_range(3) == 0);
    default: u_axi.push_ar(cmd);
  endcase
endfunction

// B and R order per id with bursts that cross a held channel
task automatic test_hold_order();
  logic [AXI_ADDR_W-1:0] pages[$];
  int unsigned rounds;
  int unsigned count;
  int unsigned held;
  int unsigned hold;
  longint ref_cycle;
  longint lines_start;
  longint lines_max;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  if (!$value$plusargs("COUNT=%d", count)) count = 40;
  hold_setup(4000);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  for (int i = 0; i < 3; i++) pages.push_back(random_page());
  hold_watch_start();
  lines_max = 0;

  for (int round = 0; round < int'(rounds); round++) begin
    held = $urandom_range(1);
    hold = $urandom_range(2500, 1500);
    for (int n = 0; n < 4; n++) hold_order_burst(pages);
    device_extend_busy(held, hold);
    hold_wait_ref(held, ref_cycle);
    if (ref_cycle < 0) break;
    hold_until  = ref_cycle + hold;
    lines_start = hold_lane_lines[held];
    for (int n = 0; n < int'(count); n++) begin
      throttle(24);
      hold_order_burst(pages);
    end
    while (cycle < ref_cycle + hold) @(posedge clk);
    if (hold_lane_lines[held] - lines_start > lines_max)
      lines_max = hold_lane_lines[held] - lines_start;
    $display(
        "hold_order: round %0d, pc%0d held %0d cycles from cycle %0d, %0d of its lines accepted in the hold, %0d bursts across both lanes so far",
        round, held, hold, ref_cycle, hold_lane_lines[held] - lines_start, hold_straddles);
    wait_idle();
  end

  // the last data written to every line of the pages
  foreach (pages[i]) begin
    for (int line = 0; line < 64; line++) begin
      read_line(random_id(4), pages[i] + AXI_ADDR_W'(64 * line));
    end
  end
  wait_idle();
  hold_watch_end("hold_order");
  $display(
      "hold_order: %0d bursts across both lanes, %0d of them accepted inside a hold, longest B wait %0d cycles",
      hold_straddles, hold_straddles_held, hold_b_latency_max);
  if (hold_straddles_held == 0)
    test_fail("hold_order: no burst across both lanes was accepted during a hold");
  if (lines_max < longint'(QUEUE_DEPTH) + 1) begin
    test_fail($sformatf(
              "hold_order: at most %0d lines of a held lane were accepted in a hold, its queue never filled",
              lines_max
              ));
  end
endtask

// writes answered while the reorder buffer is full and R is held
task automatic test_hold_rob_full();
  logic [AXI_ADDR_W-1:0] read_pages[$];
  logic [AXI_ADDR_W-1:0] write_pages[$];
  logic [AXI_ADDR_W-1:0] written[$];
  logic [AXI_ADDR_W-1:0] addr;
  axi_cmd_t cmd;
  longint read_lines;
  longint lines_start;
  longint accepted;
  longint last_ar;
  longint start;
  longint r_start;
  longint writes;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  for (int i = 0; i < 4; i++) read_pages.push_back(random_page());
  while (write_pages.size() < 4) begin
    logic [AXI_ADDR_W-1:0] page;
    page = random_page();
    if (!(page inside {read_pages})) write_pages.push_back(page);
  end
  hold_watch_start();

  for (int round = 0; round < int'(rounds); round++) begin
    // read bursts of one to eight lines until more than the buffer holds are queued
    u_axi.hold_r = 1'b1;
    r_start = r_beats;
    accepted = u_axi.ar_sent;
    lines_start = hold_ar_lines;
    read_lines = 0;
    while (read_lines < ROB_DEPTH + 48) begin
      addr = read_pages[$urandom_range(3)] + AXI_ADDR_W'(64 * $urandom_range(63));
      cmd  = make_cmd(random_id(8), addr, $urandom_range(7), 6, AXI_BURST_INCR);
      u_axi.push_ar(cmd);
      read_lines += cmd.len + 1;
    end

    // the reads stall once the buffer is full
    start   = cycle;
    last_ar = cycle;
    while (cycle - last_ar < 300 && cycle - start < 6000) begin
      @(posedge clk);
      if (arvalid && arready) last_ar = cycle;
    end
    $display(
        "hold_rob_full: round %0d, %0d read bursts of %0d lines accepted with R held, %0d bursts wait",
        round, u_axi.ar_sent - accepted, hold_ar_lines - lines_start,
        u_axi.ar_queue.size() + arvalid);
    if (u_axi.ar_queue.size() == 0 && !arvalid) begin
      test_fail("hold_rob_full: every read was accepted, the reorder buffer never filled");
    end
    if (hold_ar_lines - lines_start < ROB_DEPTH) begin
      test_fail($sformatf(
                "hold_rob_full: reads stalled at %0d lines, below the %0d of the reorder buffer",
                hold_ar_lines - lines_start,
                ROB_DEPTH
                ));
    end

    // writes to other pages, each answered within the bound while the reads wait
    writes = u_axi.b_seen;
    start  = cycle;
    for (int n = 0; n < 24; n++) begin
      addr = write_pages[$urandom_range(3)] + AXI_ADDR_W'($urandom_range(4095));
      cmd  = make_cmd(random_id(8), addr, $urandom_range(7), 6, AXI_BURST_INCR);
      u_axi.write_random(cmd, $urandom_range(3) == 0);
      for (int unsigned beat = 0; beat <= cmd.len; beat++) written.push_back(beat_addr(cmd, beat));
    end
    while (u_axi.b_seen - writes < 24 && cycle - start < HOLD_B_BOUND) @(posedge clk);
    $display(
        "hold_rob_full: round %0d, %0d of 24 write bursts answered in %0d cycles with R held, longest B wait %0d",
        round, u_axi.b_seen - writes, cycle - start, hold_b_latency_max);
    if (u_axi.b_seen - writes < 24) begin
      test_fail($sformatf(
                "hold_rob_full: %0d of 24 write bursts answered in %0d cycles while the reads waited for the reorder buffer",
                u_axi.b_seen - writes,
                HOLD_B_BOUND
                ));
    end
    if (r_beats != r_start) test_fail("hold_rob_full: R moved while it was held");
    if (u_axi.ar_queue.size() == 0 && !arvalid) begin
      test_fail("hold_rob_full: the reads were no longer blocked when the writes were answered");
    end
    u_axi.hold_r = 1'b0;
    wait_idle();
  end

  // the written lines read back
  foreach (written[i]) read_line(random_id(8), written[i] & ~AXI_ADDR_W'(63));
  wait_idle();
  hold_watch_end("hold_rob_full");
endtask

// ids of the B order test
localparam logic [AXI_ID_W-1:0] HOLD_HELD_ID = 16'h0b01;
localparam logic [AXI_ID_W-1:0] HOLD_FREE_ID = 16'h0b02;
localparam logic [AXI_ID_W-1:0] HOLD_FILL_ID = 16'h0b03;

// A write line of one ID waits behind the full queue of a held lane. A later DECERR burst of
// that ID must wait for it, while a burst of another ID on the free lane is answered in the hold.
// The scoreboard takes B as the oldest write of its ID, so a DECERR ahead of the held write fails
// its response check.
task automatic test_hold_b_order();
  int unsigned held;
  int unsigned free;
  int unsigned hold;
  int unsigned bank;
  int unsigned row;
  longint ref_cycle;
  longint free_b_cycle;
  longint held_b_cycle;
  longint filled;
  hold = 3000;
  held = $urandom_range(1);
  free = 1 - held;
  hold_setup(hold + 1000);
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  device_extend_busy(held, hold);
  hold_wait_ref(held, ref_cycle);
  if (ref_cycle < 0) return;

  // the held queue and two entries of its read FIFO fill with reads
  bank = $urandom_range(NUM_BANKS - 1);
  row  = $urandom_range((1 << ROW_BITS) - 1);
  for (int i = 0; i < int'(QUEUE_DEPTH) + 2; i++) begin
    read_line(HOLD_FILL_ID, line_addr(
              held, bank, (row + i / DATA_SLOTS) % (1 << ROW_BITS), i % DATA_SLOTS));
  end
  filled = cycle;
  while (u_axi.pending() != 0 && cycle - filled < 1000) @(posedge clk);
  repeat (20) @(posedge clk);

  // held write, then a dropped burst of its ID and a write of another ID on the free lane
  write_line(HOLD_HELD_ID, line_addr(held, bank ^ 1, row, 0));
  write_line(HOLD_HELD_ID, hole_addr());
  write_line(HOLD_FREE_ID, line_addr(free, bank, row, 0));

  free_b_cycle = -1;
  held_b_cycle = -1;
  while (cycle < ref_cycle + hold - 100) begin
    @(posedge clk);
    if (bvalid && bready && bid == HOLD_FREE_ID && free_b_cycle < 0) free_b_cycle = cycle;
    if (bvalid && bready && bid == HOLD_HELD_ID && held_b_cycle < 0) held_b_cycle = cycle;
  end
  $display(
      "hold_b_order: pc%0d held from cycle %0d for %0d cycles, B of the free ID at %0d, first B of the held ID at %0d",
      held, ref_cycle, hold, free_b_cycle, held_b_cycle);
  if (free_b_cycle < 0)
    test_fail("hold_b_order: the write of another ID was not answered in the hold");
  if (held_b_cycle >= 0)
    test_fail("hold_b_order: a burst of the held write's ID was answered in the hold");
  wait_idle();
endtask

// the host port's bounds on the write lines of a held lane
localparam int unsigned WBOUND_ABSORBED = 4;
localparam int unsigned WBOUND_WAITING = 4;
localparam int unsigned WBOUND_OPEN = 16;
localparam int unsigned WBOUND_RUN = 32;
localparam int unsigned WBOUND_RUN_IDS = 4;
localparam int unsigned WBOUND_HOLD = 3000;
localparam longint WBOUND_SETTLE = 300;
localparam longint WBOUND_MARGIN = 100;
localparam logic [7:0] WBOUND_ID_BASE = 8'h5a;
localparam logic [AXI_ID_W-1:0] WBOUND_FILL_ID = 16'h5b00;
localparam logic [AXI_ID_W-1:0] WBOUND_CHECK_ID = 16'h5b01;

// pattern bursts in AW order; a tied burst has a held line or follows one of its ID
bit wbound_on = 1'b0;
int unsigned wbound_held;
axi_cmd_t wbound_cmds[$];
bit wbound_tied[$];
bit wbound_ahead[$];
logic [1:0] wbound_resp[$];
longint wbound_b_cycle[$];
longint wbound_last_w[$];
longint wbound_end_beat[$];
int unsigned wbound_beat_burst[$];
logic [AXI_ADDR_W-1:0] wbound_beat_line[$];
int unsigned wbound_beat_lane[$];
bit wbound_beat_run[$];
longint wbound_beat_cycle[$];
int unsigned wbound_open_ids[logic [AXI_ID_W-1:0]][$];
longint wbound_aw;
longint wbound_w;
longint wbound_b;
longint wbound_open_max;
longint wbound_run_stalls;
longint wbound_run_excused;
longint wbound_row_walk;
int unsigned wbound_bank;
int unsigned wbound_row;
logic [AXI_ADDR_W-1:0] wbound_lines[$];
logic [LINE_W-1:0] wbound_line_data[logic [AXI_ADDR_W-1:0]];
logic [LINE_W-1:0] wbound_read_expect[$];
longint wbound_reads_checked;

function automatic logic [AXI_ID_W-1:0] wbound_id(int unsigned n);
  return {WBOUND_ID_BASE, 8'(n)};
endfunction

// lane of a line under the reset map, NUM_PC for a hole or a line out of range
function automatic int unsigned wbound_lane(logic [AXI_ADDR_W-1:0] addr);
  longint unsigned key;
  int unsigned pc;
  int unsigned bank;
  int unsigned row;
  int unsigned slot;
  if (u_sb.u_mem.decode(cfg_map, line_of(addr), key) != LINE_OK) return NUM_PC;
  u_sb.u_mem.split_key(key, pc, bank, row, slot);
  return pc;
endfunction

// slot 0 of a row of its own on a lane, away from the rows of the reads that fill the queue, so
// that an INCR burst of up to seven lines from it alternates the lanes within four slots
function automatic logic [AXI_ADDR_W-1:0] wbound_start(int unsigned pc);
  int unsigned bank;
  int unsigned row;
  bank = (wbound_bank + int'(wbound_row_walk)) % NUM_BANKS;
  row  = (wbound_row + 4 + int'(wbound_row_walk++)) % (1 << ROW_BITS);
  return line_addr(pc, bank, row, 0);
endfunction

function automatic void wbound_add(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                   int unsigned lines, bit tied, bit ahead, bit run);
  axi_cmd_t cmd;
  logic [AXI_DATA_W-1:0] data[$];
  logic [AXI_STRB_W-1:0] strb[$];
  logic [AXI_ADDR_W-1:0] line;
  int unsigned lane;
  bit dropped;
  cmd = make_cmd(id, addr, lines - 1, 6, AXI_BURST_INCR);
  dropped = 1'b0;
  for (int unsigned beat = 0; beat <= cmd.len; beat++) begin
    line = beat_addr(cmd, beat) & ~AXI_ADDR_W'(LINE_BYTES - 1);
    lane = wbound_lane(line);
    data.push_back(random_data());
    strb.push_back('1);
    if (lane == NUM_PC) begin
      dropped = 1'b1;
    end else begin
      wbound_lines.push_back(line);
      wbound_line_data[line] = data[beat];
    end
    wbound_beat_burst.push_back(wbound_cmds.size());
    wbound_beat_line.push_back(line);
    wbound_beat_lane.push_back(lane);
    wbound_beat_run.push_back(run);
    wbound_beat_cycle.push_back(-1);
  end
  wbound_cmds.push_back(cmd);
  wbound_tied.push_back(tied);
  wbound_ahead.push_back(ahead);
  wbound_resp.push_back(dropped ? AXI_RESP_DECERR : AXI_RESP_OKAY);
  wbound_b_cycle.push_back(-1);
  wbound_last_w.push_back(-1);
  wbound_end_beat.push_back(wbound_beat_burst.size() - 1);
  u_axi.write_burst(cmd, data, strb);
endfunction

// handshakes of the pattern, B matched to the oldest open burst of its ID
always @(posedge clk) begin
  int unsigned burst;
  if (rst_n && wbound_on) begin
    if (wvalid && !wready && wbound_w < wbound_beat_burst.size() && wbound_beat_run[wbound_w]) begin
      burst = wbound_beat_burst[wbound_w];
      if (wbound_aw <= burst && wbound_aw - wbound_b >= WBOUND_OPEN) wbound_run_excused++;
      else wbound_run_stalls++;
    end
    if (awvalid && awready) begin
      if (wbound_aw >= wbound_cmds.size() || awid != wbound_cmds[wbound_aw].id ||
          awaddr != wbound_cmds[wbound_aw].addr) begin
        test_fail(
            $sformatf(
            "hold_w_bound: AW id %h addr %h at cycle %0d is not the next burst", awid, awaddr, cycle
            ));
      end else begin
        wbound_open_ids[awid].push_back(int'(wbound_aw));
      end
      wbound_aw++;
    end
    if (wvalid && wready) begin
      if (wbound_w >= wbound_beat_burst.size()) begin
        test_fail($sformatf("hold_w_bound: W beat at cycle %0d past the pattern", cycle));
      end else begin
        wbound_beat_cycle[wbound_w] = cycle;
        wbound_last_w[wbound_beat_burst[wbound_w]] = cycle;
      end
      wbound_w++;
    end
    if (bvalid && bready && bid[15:8] == WBOUND_ID_BASE) begin
      if (!wbound_open_ids.exists(bid) || wbound_open_ids[bid].size() == 0) begin
        test_fail($sformatf("hold_w_bound: B id %h at cycle %0d with no burst open", bid, cycle));
      end else begin
        burst = wbound_open_ids[bid].pop_front();
        wbound_b_cycle[burst] = cycle;
        if (bresp != wbound_resp[burst]) begin
          test_fail($sformatf(
                    "hold_w_bound: B id %h resp %0d at cycle %0d, burst %0d needs %0d",
                    bid,
                    bresp,
                    cycle,
                    burst,
                    wbound_resp[burst]
                    ));
        end
        if (wbound_w <= wbound_end_beat[burst] || wbound_last_w[burst] >= cycle) begin
          test_fail($sformatf(
                    "hold_w_bound: B of burst %0d at cycle %0d before its last W beat", burst, cycle
                    ));
        end
      end
      wbound_b++;
    end
    if (wbound_aw - wbound_b > wbound_open_max) wbound_open_max = wbound_aw - wbound_b;
  end
end

// read data of the check ID against the data written
always @(posedge clk) begin
  if (rst_n && wbound_on && rvalid && rready && rid == WBOUND_CHECK_ID) begin
    if (wbound_read_expect.size() == 0) begin
      test_fail($sformatf("hold_w_bound: R at cycle %0d with no check read open", cycle));
    end else begin
      if (rresp != AXI_RESP_OKAY || rdata != wbound_read_expect[0]) begin
        test_fail($sformatf(
                  "hold_w_bound: check read at cycle %0d resp %0d, data %s the data written",
                  cycle,
                  rresp,
                  rdata == wbound_read_expect[0] ? "equal to" : "unlike"
                  ));
      end
      void'(wbound_read_expect.pop_front());
      wbound_reads_checked++;
    end
  end
end

function automatic void wbound_read_back(logic [AXI_ADDR_W-1:0] line);
  read_line(WBOUND_CHECK_ID, line);
  wbound_read_expect.push_back(wbound_line_data[line]);
endfunction

function automatic longint wbound_lines_accepted();
  longint lines;
  lines = 0;
  for (int unsigned burst = 0; burst < wbound_aw && burst < wbound_cmds.size(); burst++) begin
    lines += longint'(wbound_cmds[burst].len) + 1;
  end
  return lines;
endfunction

function automatic int unsigned wbound_held_taken();
  int unsigned count;
  count = 0;
  for (int unsigned beat = 0; beat < wbound_w; beat++) begin
    if (wbound_beat_lane[beat] == wbound_held) count++;
  end
  return count;
endfunction

// a busy REF on the lane, then its queue and two entries of its read FIFO filled with reads
task automatic wbound_begin(int unsigned held, output longint ref_cycle);
  wbound_held = held;
  wbound_cmds.delete();
  wbound_tied.delete();
  wbound_ahead.delete();
  wbound_resp.delete();
  wbound_b_cycle.delete();
  wbound_last_w.delete();
  wbound_end_beat.delete();
  wbound_beat_burst.delete();
  wbound_beat_line.delete();
  wbound_beat_lane.delete();
  wbound_beat_run.delete();
  wbound_beat_cycle.delete();
  wbound_open_ids.delete();
  wbound_lines.delete();
  wbound_line_data.delete();
  wbound_read_expect.delete();
  wbound_aw = 0;
  wbound_w = 0;
  wbound_b = 0;
  wbound_open_max = 0;
  wbound_run_stalls = 0;
  wbound_run_excused = 0;
  wbound_reads_checked = 0;
  wbound_row_walk = 0;
  wbound_bank = $urandom_range(NUM_BANKS - 1);
  wbound_row = $urandom_range((1 << ROW_BITS) - 1);
  device_extend_busy(held, WBOUND_HOLD);
  hold_wait_ref(held, ref_cycle);
  if (ref_cycle < 0) return;
  for (int i = 0; i < int'(QUEUE_DEPTH) + 2; i++) begin
    read_line(WBOUND_FILL_ID, line_addr(
              held, wbound_bank ^ 1, (wbound_row + i / DATA_SLOTS) % (1 << ROW_BITS), i % DATA_SLOTS
              ));
  end
  while (u_axi.pending() != 0 && cycle < ref_cycle + WBOUND_HOLD / 2) @(posedge clk);
  repeat (20) @(posedge clk);
  wbound_on = 1'b1;
endtask

// until AW and W have been still for the settle time
task automatic wbound_settle(longint ref_cycle, output longint still);
  longint aw;
  longint w;
  aw = wbound_aw;
  w = wbound_w;
  still = cycle;
  while (cycle - still < WBOUND_SETTLE && cycle < ref_cycle + WBOUND_HOLD - WBOUND_MARGIN) begin
    @(posedge clk);
    if (wbound_aw != aw || wbound_w != w) begin
      aw = wbound_aw;
      w = wbound_w;
      still = cycle;
    end
  end
  if (cycle - still < WBOUND_SETTLE) test_fail("hold_w_bound: AW and W did not settle in the hold");
endtask

// B during the hold: every burst ahead of the stop point and not tied is answered, no other
function automatic void wbound_check_b(string label);
  int unsigned answered;
  int unsigned open;
  answered = 0;
  open = 0;
  foreach (wbound_cmds[burst]) begin
    if (wbound_ahead[burst] && !wbound_tied[burst]) begin
      if (wbound_b_cycle[burst] < 0) begin
        test_fail($sformatf(
                  "hold_w_bound: %s, burst %0d id %h of the free lane not answered in the hold",
                  label,
                  burst,
                  wbound_cmds[burst].id
                  ));
      end else begin
        answered++;
      end
    end else if (wbound_b_cycle[burst] >= 0) begin
      test_fail($sformatf(
                "hold_w_bound: %s, burst %0d id %h answered at cycle %0d in the hold",
                label,
                burst,
                wbound_cmds[burst].id,
                wbound_b_cycle[burst]
                ));
    end else begin
      open++;
    end
  end
  $display("hold_w_bound: %s, %0d bursts answered in the hold, %0d open", label, answered, open);
endfunction

// free-lane lines of bursts accepted and ahead of the stop, read in the hold
task automatic wbound_read_free(string label, longint ref_cycle);
  int unsigned reads;
  longint start;
  reads = 0;
  for (int unsigned beat = 0; beat < wbound_w; beat++) begin
    if (wbound_beat_lane[beat] == 1 - wbound_held) begin
      wbound_read_back(wbound_beat_line[beat]);
      reads++;
    end
  end
  start = cycle;
  while (wbound_read_expect.size() != 0 && cycle < ref_cycle + WBOUND_HOLD - WBOUND_MARGIN)
    @(posedge clk);
  $display("hold_w_bound: %s, %0d free-lane lines read back in %0d cycles of the hold", label,
           reads, cycle - start);
  if (wbound_read_expect.size() != 0) begin
    test_fail($sformatf(
              "hold_w_bound: %s, %0d of %0d free-lane reads not returned in the hold",
              label,
              wbound_read_expect.size(),
              reads
              ));
  end
endtask

// after the hold every burst is answered and every line reads back
task automatic wbound_end(string label);
  wait_idle();
  foreach (wbound_cmds[burst]) begin
    if (wbound_b_cycle[burst] < 0) begin
      test_fail(
          $sformatf(
          "hold_w_bound: %s, burst %0d id %h never answered", label, burst, wbound_cmds[burst].id));
    end
  end
  foreach (wbound_lines[i]) wbound_read_back(wbound_lines[i]);
  wait_idle();
  if (wbound_read_expect.size() != 0) begin
    test_fail($sformatf(
              "hold_w_bound: %s, %0d reads back not returned", label, wbound_read_expect.size()));
  end
  $display("hold_w_bound: %s, %0d lines written, %0d reads checked, at most %0d bursts open",
           label, wbound_lines.size(), wbound_reads_checked, wbound_open_max);
  wbound_on = 1'b0;
endtask

// W stops at the fifth held line, while the free lane's lines ahead of it are inserted at one
// per cycle and answered in the hold
task automatic wbound_w_round(int unsigned held);
  logic [AXI_DATA_W-1:0] stop_data;
  logic [AXI_ADDR_W-1:0] stop_line;
  longint ref_cycle;
  longint still;
  longint waiting;
  longint first;
  longint last;
  int unsigned free;
  int unsigned ahead_beats;
  int unsigned stop_burst;
  int unsigned taken;
  real rate;
  free = 1 - held;
  wbound_begin(held, ref_cycle);
  if (ref_cycle < 0) return;

  // two held lines, answered and tied bursts, two more held lines, the run, then the fifth
  wbound_add(wbound_id(1), wbound_start(held), 4, 1'b1, 1'b1, 1'b0);
  wbound_add(wbound_id(2), wbound_start(free), 1, 1'b0, 1'b1, 1'b0);
  wbound_add(wbound_id(2), hole_addr(), 1, 1'b0, 1'b1, 1'b0);
  wbound_add(wbound_id(1), wbound_start(free), 1, 1'b1, 1'b1, 1'b0);
  wbound_add(wbound_id(1), hole_addr(), 1, 1'b1, 1'b1, 1'b0);
  wbound_add(wbound_id(3), wbound_start(held), 3, 1'b1, 1'b1, 1'b0);
  for (int n = 0; n < int'(WBOUND_RUN); n++) begin
    wbound_add(wbound_id(4 + n % WBOUND_RUN_IDS), wbound_start(free), 1, 1'b0, 1'b1, 1'b1);
  end
  ahead_beats = wbound_beat_burst.size();
  stop_burst  = wbound_cmds.size();
  stop_line   = wbound_start(held);
  wbound_add(wbound_id(8), stop_line, 1, 1'b1, 1'b0, 1'b0);
  stop_data = wbound_line_data[stop_line];

  // single lines behind the stop, more than AW may take, then a burst over both lanes
  wbound_add(wbound_id(2), wbound_start(free), 1, 1'b0, 1'b0, 1'b0);
  wbound_add(wbound_id(9), wbound_start(free), 1, 1'b0, 1'b0, 1'b0);
  wbound_add(wbound_id(8), wbound_start(free), 1, 1'b1, 1'b0, 1'b0);
  wbound_add(wbound_id(9), wbound_start(held), 1, 1'b1, 1'b0, 1'b0);
  wbound_add(wbound_id(4), wbound_start(free), 1, 1'b0, 1'b0, 1'b0);
  wbound_add(wbound_id(10), wbound_start(free), 2, 1'b1, 1'b0, 1'b0);
  wbound_add(wbound_id(5), wbound_start(free), 1, 1'b0, 1'b0, 1'b0);
  wbound_add(wbound_id(9), hole_addr(), 1, 1'b1, 1'b0, 1'b0);

  wbound_settle(ref_cycle, still);
  taken   = wbound_held_taken();
  waiting = wbound_lines_accepted() - wbound_w;
  $display(
      "hold_w_bound: pc%0d held from cycle %0d, W stopped at cycle %0d after %0d of %0d beats ahead, %0d held lines absorbed, AW stopped after %0d bursts with %0d lines waiting for data",
      held, ref_cycle, still, wbound_w, ahead_beats, taken, wbound_aw, waiting);

  // W stops at the fifth held line, with its beat offered
  if (wbound_w != ahead_beats || taken != WBOUND_ABSORBED) begin
    test_fail($sformatf(
              "hold_w_bound: W took %0d beats with %0d lines of the held pc%0d, the stop needs %0d beats with %0d",
              wbound_w,
              taken,
              held,
              ahead_beats,
              WBOUND_ABSORBED
              ));
  end
  if (!(wvalid && !wready && wdata == stop_data)) begin
    test_fail($sformatf(
              "hold_w_bound: at cycle %0d W shows valid %0b ready %0b, the fifth held line is not the beat held",
              cycle,
              wvalid,
              wready
              ));
  end

  // AW stops too; its bound in lines is the subject of hold_aw_wait
  if (!(awvalid && !awready)) begin
    test_fail($sformatf(
              "hold_w_bound: AW valid %0b ready %0b behind the stopped W", awvalid, awready));
  end
  if (wbound_b_cycle[stop_burst] >= 0) test_fail("hold_w_bound: the stopped burst was answered");

  wbound_check_b("W round");
  wbound_read_free("W round", ref_cycle);

  // still stopped at the end of the hold
  while (cycle < ref_cycle + WBOUND_HOLD - WBOUND_MARGIN) @(posedge clk);
  if (wbound_w != ahead_beats || !(wvalid && !wready)) begin
    test_fail($sformatf("hold_w_bound: W moved on to %0d beats before the hold ended", wbound_w));
  end
  wbound_check_b("W round, end of the hold");
  wbound_end("W round");

  // the free lane's run ahead of the stop
  first = -1;
  last  = -1;
  foreach (wbound_beat_run[beat]) begin
    if (!wbound_beat_run[beat]) continue;
    if (first < 0) first = wbound_beat_cycle[beat];
    last = wbound_beat_cycle[beat];
  end
  rate = real'(WBOUND_RUN) / real'(last - first + 1);
  $display(
      "hold_w_bound: %0d free lines in %0d cycles, %0.3f lines per cycle, %0d stalls, %0d of them with 16 bursts open",
      WBOUND_RUN, last - first + 1, rate, wbound_run_stalls + wbound_run_excused,
      wbound_run_excused);
  figure("hold_w_bound_free_rate", rate, "lines_per_cycle", "1.0");
  if (first < 0 || wbound_run_stalls != 0) begin
    test_fail($sformatf(
              "hold_w_bound: the free lane's run stalled in %0d cycles with fewer than 16 bursts open",
              wbound_run_stalls
              ));
  end
endtask

// AW stops at 16 open bursts when the bursts of one ID follow a held line
task automatic wbound_open_round(int unsigned held);
  longint ref_cycle;
  longint still;
  int unsigned free;
  free = 1 - held;
  wbound_begin(held, ref_cycle);
  if (ref_cycle < 0) return;

  // one held line of an ID, then single free lines of it and of another
  wbound_add(wbound_id(11), wbound_start(held), 1, 1'b1, 1'b1, 1'b0);
  for (int n = 1; n <= int'(WBOUND_OPEN) + 4; n++) begin
    case (n)
      2, 5, 8: wbound_add(wbound_id(12), wbound_start(free), 1, 1'b0, 1'b1, 1'b0);
      6: wbound_add(wbound_id(12), hole_addr(), 1, 1'b0, 1'b1, 1'b0);
      4: wbound_add(wbound_id(11), hole_addr(), 1, 1'b1, 1'b1, 1'b0);
      default: wbound_add(wbound_id(11), wbound_start(free), 1, 1'b1, 1'b1, 1'b0);
    endcase
  end

  wbound_settle(ref_cycle, still);
  for (int unsigned burst = wbound_aw; burst < wbound_cmds.size(); burst++) wbound_ahead[burst] = 0;
  $display(
      "hold_w_bound: pc%0d held from cycle %0d, AW stopped at cycle %0d after %0d of %0d bursts with %0d open, W took %0d of %0d beats",
      held, ref_cycle, still, wbound_aw, wbound_cmds.size(), wbound_aw - wbound_b, wbound_w,
      wbound_lines_accepted());
  if (wbound_aw - wbound_b != WBOUND_OPEN || !(awvalid && !awready)) begin
    test_fail($sformatf(
              "hold_w_bound: AW stopped with %0d bursts open (valid %0b ready %0b), the bound is %0d",
              wbound_aw - wbound_b,
              awvalid,
              awready,
              WBOUND_OPEN
              ));
  end
  if (wbound_w != wbound_lines_accepted()) begin
    test_fail($sformatf(
              "hold_w_bound: W took %0d of the %0d lines of the bursts accepted",
              wbound_w,
              wbound_lines_accepted()
              ));
  end
  wbound_check_b("open round");
  wbound_read_free("open round", ref_cycle);
  while (cycle < ref_cycle + WBOUND_HOLD - WBOUND_MARGIN) @(posedge clk);
  if (wbound_aw - wbound_b != WBOUND_OPEN) begin
    test_fail($sformatf("hold_w_bound: %0d bursts open at the end of the hold", wbound_aw - wbound_b
              ));
  end
  wbound_check_b("open round, end of the hold");
  wbound_end("open round");
endtask

// AW stops once four lines wait for their data behind W stopped at the fifth held line. A burst
// is taken whole, so it may carry the count past four by one line less than its length.
task automatic test_hold_aw_wait();
  longint ref_cycle;
  longint still;
  longint waiting;
  int unsigned held;
  int unsigned lines;
  held = $urandom_range(1);
  if ($value$plusargs("HELD=%d", held)) held = held % NUM_PC;
  if (!$value$plusargs("LINES=%d", lines)) lines = 1;
  hold_setup(WBOUND_HOLD + 1000);
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  hold_watch_start();
  wbound_begin(held, ref_cycle);
  if (ref_cycle < 0) return;

  // five single held lines, then bursts that start on the free lane
  for (int n = 0; n <= int'(WBOUND_ABSORBED); n++) begin
    wbound_add(wbound_id(13), wbound_start(held), 1, 1'b1, n < int'(WBOUND_ABSORBED), 1'b0);
  end
  for (int n = 0; n < 2 * int'(WBOUND_WAITING); n++) begin
    wbound_add(wbound_id(14), wbound_start(1 - held), lines, 1'b1, 1'b0, 1'b0);
  end

  wbound_settle(ref_cycle, still);
  waiting = wbound_lines_accepted() - wbound_w;
  $display(
      "hold_aw_wait: pc%0d held from cycle %0d, bursts of %0d lines behind the stop, W took %0d beats, AW took %0d bursts of %0d lines and stopped at cycle %0d with %0d lines waiting for data",
      held, ref_cycle, lines, wbound_w, wbound_aw, wbound_lines_accepted(), still, waiting);
  if (wbound_w != WBOUND_ABSORBED || wbound_held_taken() != WBOUND_ABSORBED) begin
    test_fail($sformatf(
              "hold_aw_wait: W took %0d beats, %0d of them held lines, before it stopped",
              wbound_w,
              wbound_held_taken()
              ));
  end
  if (waiting < WBOUND_WAITING || waiting > WBOUND_WAITING + lines - 1 || !(awvalid && !awready))
  begin
    test_fail($sformatf(
              "hold_aw_wait: AW stopped with %0d lines waiting for data (valid %0b ready %0b), the bound is %0d to %0d",
              waiting,
              awvalid,
              awready,
              WBOUND_WAITING,
              WBOUND_WAITING + lines - 1
              ));
  end
  wbound_check_b("AW wait");
  while (cycle < ref_cycle + WBOUND_HOLD - WBOUND_MARGIN) @(posedge clk);
  wbound_check_b("AW wait, end of the hold");
  wbound_end("AW wait");
  hold_watch_end("hold_aw_wait");
endtask

// both bounds, one on each lane
task automatic test_hold_w_bound();
  int unsigned held;
  held = $urandom_range(1);
  if ($value$plusargs("HELD=%d", held)) held = held % NUM_PC;
  hold_setup(WBOUND_HOLD + 1000);
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  hold_watch_start();
  wbound_w_round(held);
  wbound_open_round(1 - held);
  hold_watch_end("hold_w_bound");
endtask

task automatic run_hold_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "hold_free_channel": fork begin test_random_start(); test_hold_free_channel(1'b0); end join
    "perf_hold_free_channel": fork begin test_random_start(); test_hold_free_channel(1'b1); end join
    "hold_order": fork begin test_random_start(); test_hold_order(); end join
    "hold_rob_full": fork begin test_random_start(); test_hold_rob_full(); end join
    "hold_b_order": fork begin test_random_start(); test_hold_b_order(); end join
    "hold_w_bound": fork begin test_random_start(); test_hold_w_bound(); end join
    "hold_aw_wait": fork begin test_random_start(); test_hold_aw_wait(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
