// R beats of one id
task automatic collect_r(logic [AXI_ID_W-1:0] id, int unsigned beats,
                         ref logic [AXI_DATA_W-1:0] data[$]);
  data.delete();
  while (data.size() < beats) begin
    @(posedge clk);
    if (rvalid && rready && rid == id) data.push_back(rdata);
  end
endtask

task automatic wait_ar(logic [AXI_ID_W-1:0] id);
  do @(posedge clk); while (!(arvalid && arready && arid == id));
endtask

task automatic wait_b(logic [AXI_ID_W-1:0] id);
  do @(posedge clk); while (!(bvalid && bready && bid == id));
endtask

function automatic logic [AXI_DATA_W-1:0] merge_line(
    logic [AXI_DATA_W-1:0] old_data, logic [AXI_DATA_W-1:0] new_data, logic [AXI_STRB_W-1:0] strb);
  logic [AXI_DATA_W-1:0] result;
  result = old_data;
  for (int b = 0; b < AXI_STRB_W; b++) begin
    if (strb[b]) result[b*8+:8] = new_data[b*8+:8];
  end
  return result;
endfunction

function automatic void write_line_data(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                        logic [AXI_DATA_W-1:0] data, logic [AXI_STRB_W-1:0] strb);
  logic [AXI_DATA_W-1:0] beats  [$];
  logic [AXI_STRB_W-1:0] strobes[$];
  beats.push_back(data);
  strobes.push_back(strb);
  u_axi.write_burst(make_cmd(id, addr, 0, 6, AXI_BURST_INCR), beats, strobes);
endfunction

// one line as narrow beats
function automatic void write_line_beats(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                         logic [AXI_DATA_W-1:0] data, logic [AXI_STRB_W-1:0] strb);
  logic [AXI_DATA_W-1:0] beats[$];
  logic [AXI_STRB_W-1:0] strobes[$];
  int unsigned size;
  size = $urandom_range(6, 3);
  for (int n = 0; n < LINE_BYTES >> size; n++) begin
    beats.push_back(data);
    strobes.push_back(strb);
  end
  u_axi.write_burst(make_cmd(id, addr, (LINE_BYTES >> size) - 1, size, AXI_BURST_INCR), beats,
                    strobes);
endfunction

function automatic logic [AXI_STRB_W-1:0] random_strobes();
  case ($urandom_range(
      3
  ))
    0: return '1;
    1: return {$urandom(), $urandom()};
    2: return AXI_STRB_W'(64'hff) << (8 * $urandom_range(7));
    default: return AXI_STRB_W'(1) << $urandom_range(AXI_STRB_W - 1);
  endcase
endfunction

task automatic expect_line(string what, logic [AXI_ID_W-1:0] id, logic [AXI_DATA_W-1:0] seen,
                           logic [AXI_DATA_W-1:0] expected, logic [AXI_DATA_W-1:0] newer);
  if (seen !== expected) begin
    test_fail($sformatf(
              "%s: id %h read %s data (low word %h, expected %h)",
              what,
              id,
              (seen === newer) ? "the later write's" : "wrong",
              seen[63:0],
              expected[63:0]
              ));
  end
endtask

// reads between writes to one line
task automatic test_order_forward_race();
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_DATA_W-1:0] old_line;
  logic [AXI_DATA_W-1:0] newer;
  logic [AXI_DATA_W-1:0] seen[$];
  logic [AXI_STRB_W-1:0] strb;
  axi_wbeat_t beat;
  int unsigned delay;
  int unsigned writes_before;
  int unsigned writes_after;
  int unsigned count;
  bit hold;
  if (!$value$plusargs("COUNT=%d", count)) count = 120;
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_init();
  for (int i = 0; i < int'(count); i++) begin
    addr = random_line();
    delay = $urandom_range(12, 3);
    hold = $urandom_range(3) != 0;
    writes_before = $urandom_range(3, 1);
    writes_after = $urandom_range(3, 1);
    old_line = random_data();
    write_line_data(16'h10, addr, old_line, '1);
    wait_idle();

    // read between queued writes
    for (int n = 0; n < writes_before; n++) begin
      data = random_data();
      strb = (i % 2 == 0) ? '1 : random_strobes();
      write_line_beats(16'h20, addr, data, strb);
      old_line = merge_line(old_line, data, strb);
    end
    for (int n = 0; n < writes_before; n++) wait_b(16'h20);

    // a short wait moves the read insert across the write's first burst
    wait_cycles($urandom_range(1) == 0 ? 0 : $urandom_range(24));
    u_axi.hold_r = hold;
    read_line(16'h30, addr);
    newer = old_line;
    fork
      collect_r(16'h30, 1, seen);
      begin
        wait_ar(16'h30);
        wait_cycles(delay);
        for (int n = 0; n < writes_after; n++) begin
          data = random_data();
          strb = random_strobes();
          write_line_beats(16'h40, addr, data, strb);
          newer = merge_line(newer, data, strb);
        end
        for (int n = 0; n < writes_after; n++) wait_b(16'h40);
        wait_cycles($urandom_range(40));
        u_axi.hold_r = 1'b0;
      end
    join
    expect_line("read after B, ahead of later writes", 16'h30, seen[0], old_line, newer);
    wait_idle();
    old_line  = newer;

    // W after the read
    beat.data = random_data();
    beat.strb = random_strobes();
    beat.last = 1'b1;
    u_axi.push_aw(make_cmd(16'h50, addr, 0, 6, AXI_BURST_INCR));
    while (u_axi.pending() != 0) @(posedge clk);
    u_axi.hold_r = hold;
    read_line(16'h60, addr);
    fork
      collect_r(16'h60, 1, seen);
      begin
        wait_ar(16'h60);
        wait_cycles(delay);
        u_axi.push_w(beat);
        wait_b(16'h50);
        wait_cycles($urandom_range(40));
        u_axi.hold_r = 1'b0;
      end
    join
    newer = merge_line(old_line, beat.data, beat.strb);
    expect_line("read ahead of a write that waited for W", 16'h60, seen[0], old_line, newer);
    wait_idle();
    old_line  = newer;

    // W ahead of AW
    beat.data = random_data();
    beat.strb = random_strobes();
    u_axi.push_w(beat);
    for (int n = 0; n < 20 && u_axi.pending() != 0; n++) @(posedge clk);
    u_axi.hold_r = hold;
    read_line(16'h70, addr);
    fork
      collect_r(16'h70, 1, seen);
      begin
        wait_ar(16'h70);
        wait_cycles(delay);
        u_axi.push_aw(make_cmd(16'h80, addr, 0, 6, AXI_BURST_INCR));
        wait_b(16'h80);
        wait_cycles($urandom_range(40));
        u_axi.hold_r = 1'b0;
      end
    join
    newer = merge_line(old_line, beat.data, beat.strb);
    expect_line("read ahead of a write whose AW came last", 16'h70, seen[0], old_line, newer);
    wait_idle();
  end
endtask

// forwarding under device read load
task automatic forward_after_b(logic [AXI_ID_W-1:0] first_id, int unsigned count, ref bit running);
  logic [AXI_ADDR_W-1:0] addr;
  logic [  AXI_ID_W-1:0] id;
  for (int n = 0; n < count; n++) begin
    addr = random_line();
    id   = first_id + AXI_ID_W'(n);
    write_line_beats(id, addr, random_data(), '1);
    wait_b(id);
    wait_cycles($urandom_range(3) == 0 ? $urandom_range(12) : 0);
    read_line(first_id + AXI_ID_W'($urandom_range(3)), addr);
  end
  running = 1'b0;
endtask

task automatic test_order_forward_mix();
  bit first_running;
  bit second_running;
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 200;
  for (int round = 0; round < 3; round++) begin
    u_axi.set_gaps(0, 0, 0, 15 * round, 15 * round);
    wait_init();
    first_running  = 1'b1;
    second_running = 1'b1;
    fork
      forward_after_b(16'h1000, count, first_running);
      forward_after_b(16'h2000, count, second_running);
      while (first_running || second_running) begin
        if (u_axi.reads_open() < 12 && u_axi.pending() < 4) begin
          u_axi.push_ar(make_cmd(AXI_ID_W'($urandom_range(3)), random_page(), 63, 6, AXI_BURST_INCR
                        ));
        end
        @(posedge clk);
      end
    join
    wait_idle();
  end
endtask

// whole line on narrow beats
task automatic test_order_narrow_whole_line();
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] lines[2];
  logic [AXI_DATA_W-1:0] seen[$];
  axi_cmd_t cmd;
  int unsigned beats;
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 150;
  u_axi.set_gaps(0, 0, 0, 20, 0);
  wait_init();
  for (int i = 0; i < int'(count); i++) begin
    // two neighbouring lines
    addr = random_line() & ~AXI_ADDR_W'(LINE_BYTES);
    foreach (lines[n]) begin
      lines[n] = random_data();
      write_line_data(16'h1, addr + AXI_ADDR_W'(n * LINE_BYTES), lines[n], '1);
    end
    if (i % 2 == 0) wait_idle();
    else wait_b(16'h1);
    case ($urandom_range(
        2
    ))
      0: begin
        cmd = make_cmd(
            16'h2,
            addr + AXI_ADDR_W'($urandom_range(
                LINE_BYTES - 1
            )),
            15,
            $urandom_range(
                5
            ),
            AXI_BURST_FIXED
        );
      end
      1: begin
        cmd = make_cmd(16'h2, addr, 7, $urandom_range(4, 3), AXI_BURST_WRAP);
        cmd.addr += AXI_ADDR_W'($urandom_range(7) << cmd.size);
      end
      default: begin
        cmd = make_cmd(
            16'h2,
            addr + AXI_ADDR_W'($urandom_range(
                2 * LINE_BYTES - 1
            )),
            0,
            $urandom_range(
                5
            ),
            AXI_BURST_INCR
        );
        beats = int'((addr + 2 * LINE_BYTES - (cmd.addr & ~AXI_ADDR_W'((1 << cmd.size) - 1))) >>
                     cmd.size);
        cmd.len = 8'($urandom_range(beats - 1));
      end
    endcase
    u_axi.push_ar(cmd);
    collect_r(16'h2, cmd.len + 1, seen);
    foreach (seen[n]) begin
      logic [AXI_DATA_W-1:0] expected;
      expected = lines[line_of(beat_addr(cmd, n))!=line_of(addr)];
      if (seen[n] !== expected) begin
        test_fail($sformatf(
                  "narrow read %h size %0d burst %0d beat %0d does not carry its whole line",
                  cmd.addr,
                  cmd.size,
                  cmd.burst,
                  n
                  ));
        break;
      end
    end
    wait_idle();
  end
endtask

// same-line storm
task automatic test_order_line_storm();
  logic [AXI_ADDR_W-1:0] lines[$];
  logic [AXI_ADDR_W-1:0] addr;
  axi_cmd_t cmd;
  int unsigned size;
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 400;
  wait_init();
  for (int round = 0; round < 6; round++) begin
    lines.delete();
    addr = random_line();
    for (int i = 0; i < 4; i++) lines.push_back(addr ^ AXI_ADDR_W'(i << LINE_OFFSET_W));
    u_axi.set_gaps(0, 0, 0, 10 * round, 10 * round);
    for (int n = 0; n < int'(count); n++) begin
      throttle(16);
      addr = lines[$urandom_range(3)] + AXI_ADDR_W'($urandom_range(63));
      size = $urandom_range(6);
      case ($urandom_range(
          7
      ))
        0: cmd = make_cmd(random_id(32), addr, $urandom_range(15), size, AXI_BURST_FIXED);
        1: cmd = make_cmd(random_id(32), addr, (2 << $urandom_range(1)) - 1, size, AXI_BURST_WRAP);
        2: cmd = make_cmd(random_id(32), addr, $urandom_range(3), size, AXI_BURST_INCR);
        default: cmd = make_cmd(random_id(32), addr, 0, 6, AXI_BURST_INCR);
      endcase
      if ($urandom_range(1) == 0) u_axi.write_random(cmd, $urandom_range(1));
      else u_axi.push_ar(cmd);
    end
    wait_idle();
  end
endtask

// wrap revisits and fixed bursts
task automatic test_order_wrap_fixed();
  axi_cmd_t cmds[$];
  axi_cmd_t cmd;
  logic [AXI_ADDR_W-1:0] page;
  int unsigned beats;
  int unsigned size;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 20;
  u_axi.set_gaps(10, 10, 10, 20, 20);
  wait_init();
  for (int round = 0; round < int'(rounds); round++) begin
    page = random_page();
    for (int i = 0; i < 8; i++) begin
      // wrap container started mid-line
      beats = 4 << $urandom_range(2);
      size = $urandom_range(5, $clog2(2 * LINE_BYTES / beats));
      cmd = make_cmd(random_id(8), page + AXI_ADDR_W'($urandom_range(4095)), beats - 1, size,
                     AXI_BURST_WRAP);
      if ((cmd.addr & (LINE_BYTES - 1)) >> size == 0) cmd.addr += AXI_ADDR_W'(1 << size);
      cmds.push_back(cmd);
      cmds.push_back(make_cmd(
                     random_id(
                         8
                     ),
                     page + AXI_ADDR_W'($urandom_range(
                         4095
                     )),
                     15,
                     $urandom_range(
                         5
                     ),
                     AXI_BURST_FIXED
                     ));
    end
    foreach (cmds[i]) begin
      u_axi.write_random(cmds[i], $urandom_range(1));
      cmd = cmds[i];
      cmd.id = random_id(8) + 16'h1;
      u_axi.push_ar(cmd);
    end
    wait_idle();
    foreach (cmds[i]) begin
      cmd = cmds[i];
      cmd.id = random_id(8);
      u_axi.push_ar(cmd);
      cmd.addr = cmd.addr & ~AXI_ADDR_W'(LINE_BYTES * 16 - 1);
      u_axi.push_ar(make_cmd(cmd.id, cmd.addr, 15, 6, AXI_BURST_INCR));
    end
    wait_idle();
    cmds.delete();
  end
endtask

// 256-beat bursts
task automatic test_order_long_bursts();
  axi_cmd_t cmd;
  logic [AXI_ADDR_W-1:0] page;
  u_axi.set_gaps(5, 5, 5, 20, 20);
  wait_init();
  for (int round = 0; round < 3; round++) begin
    for (int size = 0; size <= 6; size++) begin
      page = random_page();
      cmd = make_cmd(random_id(16), page + AXI_ADDR_W'($urandom_range(63)), 255, size,
                     AXI_BURST_INCR);
      u_axi.write_random(cmd, size != 6);
      for (int i = 0; i < 6; i++) issue_random(random_id(16) + 16'h2, page, 4, 50);
      cmd.id = random_id(16) + 16'h1;
      u_axi.push_ar(cmd);
      for (int i = 0; i < 6; i++) issue_random(random_id(16) + 16'h2, page, 4, 50);
      u_axi.push_ar(make_cmd(cmd.id, page, 63, 6, AXI_BURST_INCR));
    end
    wait_idle();
  end
endtask

// same lines with full buffers
task automatic test_order_full_buffers();
  logic [AXI_ADDR_W-1:0] lines[$];
  int unsigned read_lines;
  int unsigned len;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  for (int i = 0; i < 40; i++) lines.push_back(random_line());
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_init();
  for (int round = 0; round < int'(rounds); round++) begin
    u_axi.hold_r = 1'b1;
    u_axi.set_gaps(0, 0, 0, 0, (round % 2 == 0) ? 95 : 30);
    read_lines = 0;
    for (int i = 0; i < 240; i++) begin
      if ($urandom_range(2) == 0) begin
        write_line_data(random_id(48), lines[$urandom_range(39)], random_data(), random_strobes());
      end else if ($urandom_range(3) == 0) begin
        len = $urandom_range(15);
        read_lines += len + 1;
        u_axi.push_ar(
            make_cmd(
            random_id(48), lines[$urandom_range(39)] & ~AXI_ADDR_W'(12'hfff), len, 6, AXI_BURST_INCR
            ));
      end else begin
        read_lines++;
        read_line(random_id(48), lines[$urandom_range(39)]);
      end
    end
    wait_cycles(3000);

    // more lines were asked for than the reorder buffer holds, so AR must be stalled by now
    $display("full_buffers: %0d read lines asked for, %0d bursts open with R held", read_lines,
             u_axi.reads_open());
    if (read_lines > ROB_DEPTH + 16 && !(arvalid && !arready)) begin
      test_fail($sformatf("%0d read lines issued with R held and AR is not stalled", read_lines));
    end
    u_axi.hold_r = 1'b0;
    wait_idle();
  end
endtask

// many bursts at one id
task automatic test_order_one_id();
  axi_cmd_t cmd;
  logic [AXI_ADDR_W-1:0] hot[4];
  int unsigned count;
  if (!$value$plusargs("COUNT=%d", count)) count = 300;
  foreach (hot[i]) hot[i] = random_page();
  wait_init();
  for (int round = 0; round < 4; round++) begin
    u_axi.set_gaps(0, 0, 0, 25 * round, 25 * round);
    for (int n = 0; n < int'(count); n++) begin
      throttle(40);
      cmd = random_cmd(16'h5a5a, hot[$urandom_range(3)], 4);
      if ($urandom_range(9) == 0) cmd.id = 16'h1;
      if ($urandom_range(2) == 0) u_axi.write_random(cmd, $urandom_range(1));
      else u_axi.push_ar(cmd);
    end
    wait_idle();
  end
endtask

// address map with xor folding
function automatic logic [LINE_ADDR_W-1:0] mapped_line(
    cfg_map_t map, int unsigned pc, int unsigned bank, int unsigned row, int unsigned slot);
  logic [LINE_ADDR_W-1:0] la;
  logic [  MAX_ROW_W-1:0] row_bits;
  logic [ MAX_BANK_W-1:0] bank_bits;
  la = '0;
  row_bits = MAX_ROW_W'(row);
  bank_bits = MAX_BANK_W'(bank);
  for (int unsigned i = 0; i < BANK_W; i++) begin
    bank_bits[i] = bank_bits[i] ^ (^(row_bits & map.bank_xor[i]));
  end
  la[map.pc_sel] = pc[0];
  for (int unsigned i = 0; i < BANK_W; i++) la[map.bank_sel[i]] = bank_bits[i];
  for (int unsigned j = 0; j < ROW_BITS; j++) la[map.row_sel[j]] = row_bits[j];
  for (int unsigned k = 0; k < SLOT_W; k++) la[map.slot_sel[k]] = slot[k];
  return la;
endfunction

function automatic cfg_map_t random_map();
  cfg_map_t map;
  int unsigned low[$];
  int unsigned high[$];
  map = '0;

  // pseudo channel and slot on the low six bits puts holes inside every 4 KB page
  for (int unsigned n = 0; n < 1 + SLOT_W; n++) low.push_back(n);
  for (int unsigned n = 1 + SLOT_W; n < 1 + SLOT_W + BANK_W + ROW_BITS; n++) high.push_back(n);
  low.shuffle();
  high.shuffle();
  map.pc_sel = MAP_SEL_W'(low.pop_front());
  for (int unsigned k = 0; k < SLOT_W; k++) map.slot_sel[k] = MAP_SEL_W'(low.pop_front());
  for (int unsigned i = 0; i < BANK_W; i++) begin
    map.bank_sel[i] = MAP_SEL_W'(high.pop_front());
    map.bank_xor[i] = MAX_ROW_W'($urandom() & ((1 << ROW_BITS) - 1));
  end
  for (int unsigned j = 0; j < ROW_BITS; j++) map.row_sel[j] = MAP_SEL_W'(high.pop_front());
  return map;
endfunction

task automatic program_map(cfg_map_t map);
  logic [31:0] value;
  reg_write(REG_MAP_BANK0 - 4, 32'(map.pc_sel));
  value = '0;
  for (int unsigned i = 0; i < BANK_W && i < 4; i++) value[8*i+:8] = 8'(map.bank_sel[i]);
  reg_write(REG_MAP_BANK0, value);
  reg_write(REG_MAP_BANK0 + 4, (BANK_W > 4) ? 32'(map.bank_sel[4]) : 32'h0);
  for (int unsigned m = 0; m < 4; m++) begin
    value = '0;
    for (int unsigned j = 4 * m; j < 4 * m + 4 && j < ROW_BITS; j++) begin
      value[8*(j%4)+:8] = 8'(map.row_sel[j]);
    end
    reg_write(REG_MAP_BANK0 + 12 + 4 * m, value);
  end
  value = '0;
  for (int unsigned k = 0; k < 4; k++) value[8*k+:8] = 8'(map.slot_sel[k]);
  reg_write(REG_MAP_SLOT0, value);
  reg_write(REG_MAP_SLOT0 + 4, 32'(map.slot_sel[4]));
  for (int unsigned m = 0; m < (BANK_W + 1) / 2; m++) begin
    value = '0;
    value[15:0] = 16'(map.bank_xor[2*m]);
    if (2 * m + 1 < BANK_W) value[31:16] = 16'(map.bank_xor[2*m+1]);
    reg_write(REG_MAP_SLOT0 + 8 + 4 * m, value);
  end
endtask

cfg_map_t order_map;

task automatic poke_line(int unsigned pc, int unsigned bank, int unsigned row, int unsigned slot,
                         logic [LINE_W-1:0] data);
  if (pc == 0) begin
    g_dev[0].u_dev.poke_burst(bank, row, 2 * slot, data[BURST_W-1:0]);
    g_dev[0].u_dev.poke_burst(bank, row, 2 * slot + 1, data[LINE_W-1:BURST_W]);
  end else begin
    g_dev[1].u_dev.poke_burst(bank, row, 2 * slot, data[BURST_W-1:0]);
    g_dev[1].u_dev.poke_burst(bank, row, 2 * slot + 1, data[LINE_W-1:BURST_W]);
  end
endtask

function automatic logic [LINE_W-1:0] peek_line(int unsigned pc, int unsigned bank,
                                                int unsigned row, int unsigned slot);
  if (pc == 0) begin
    return {
      g_dev[0].u_dev.peek_burst(bank, row, 2 * slot + 1),
      g_dev[0].u_dev.peek_burst(bank, row, 2 * slot)
    };
  end
  return {
    g_dev[1].u_dev.peek_burst(bank, row, 2 * slot + 1),
    g_dev[1].u_dev.peek_burst(bank, row, 2 * slot)
  };
endfunction

task automatic test_order_map_xor();
  cfg_map_t map;
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_DATA_W-1:0] seen[$];
  logic [AXI_DATA_W-1:0] written[$];
  int unsigned rows[$];
  int unsigned slots[$];
  int unsigned locations;
  int unsigned count;
  longint wr_start;
  if (!$value$plusargs("COUNT=%d", count)) count = 600;
  wait_init();
  map = random_map();
  program_map(map);
  order_map = map;
  force cfg_map = order_map;
  u_axi.set_gaps(0, 0, 0, 0, 0);

  // backdoor lines read through the map
  locations = 0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int unsigned row;
      int unsigned slot;
      row  = $urandom_range((1 << ROW_BITS) - 1);
      slot = $urandom_range(DATA_SLOTS - 1);
      data = random_data();
      poke_line(pc, bank, row, slot, data);
      addr = {mapped_line(map, pc, bank, row, slot), 6'b0};
      read_line(16'h77, addr);
      collect_r(16'h77, 1, seen);
      if (seen[0] !== data) begin
        test_fail(
            $sformatf(
            "map: line %h did not read pc %0d bank %0d row %0d slot %0d", addr, pc, bank, row, slot
            ));
      end
      locations++;
    end
  end

  // writes checked on the device
  // check-burst write-backs are WR commands too, so only data writes are counted
  wr_start = wr_count[0] + wr_count[1] - check_wr_count[0] - check_wr_count[1];
  for (int pc = 0; pc < NUM_PC; pc++) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      rows.push_back($urandom_range((1 << ROW_BITS) - 1));
      slots.push_back($urandom_range(DATA_SLOTS - 1));
      data = random_data();
      written.push_back(data);
      write_line_data(random_id(16), {mapped_line(map, pc, bank, rows[$], slots[$]), 6'b0}, data,
                      '1);
    end
  end
  wait_idle();
  for (
      int n = 0;
      n < 20000 && wr_count[0] + wr_count[1] - check_wr_count[0] - check_wr_count[1] -
       wr_start < 2 * written.size();
      n++
  ) begin
    @(posedge clk);
  end
  wait_cycles(20);
  foreach (written[n]) begin
    int unsigned pc;
    int unsigned bank;
    pc   = n / NUM_BANKS;
    bank = n % NUM_BANKS;
    data = peek_line(pc, bank, rows[n], slots[n]);
    if (data !== written[n]) begin
      test_fail($sformatf(
                "map: write to pc %0d bank %0d row %0d slot %0d not found on the device",
                pc,
                bank,
                rows[n],
                slots[n]
                ));
    end
  end
  $display("map: %0d locations read and %0d written through the new map", locations,
           written.size());

  // random traffic across holes
  u_axi.set_gaps(5, 5, 5, 20, 20);
  random_traffic(count, 16, 4, 64, 50);
  wait_idle();
  if (u_sb.decerr_lines == 0) test_fail("map: no burst touched a hole");
endtask

task automatic run_order_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "order_forward_race": fork begin test_random_start(); test_order_forward_race(); end join
    "order_narrow_whole_line": fork begin test_random_start(); test_order_narrow_whole_line(); end join
    "order_forward_mix": fork begin test_random_start(); test_order_forward_mix(); end join
    "order_line_storm": fork begin test_random_start(); test_order_line_storm(); end join
    "order_wrap_fixed": fork begin test_random_start(); test_order_wrap_fixed(); end join
    "order_long_bursts": fork begin test_random_start(); test_order_long_bursts(); end join
    "order_full_buffers": fork begin test_random_start(); test_order_full_buffers(); end join
    "order_one_id": fork begin test_random_start(); test_order_one_id(); end join
    "order_map_xor": fork begin test_random_start(); test_order_map_xor(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
