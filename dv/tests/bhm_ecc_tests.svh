// ECC error log and patrol scrub registers; ERR_BUCKET_ROW, SCRUB_COUNT and SCRUB_FIXED follow
// the register map, because the header does not list them yet
localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h240;
localparam logic [APB_ADDR_W-1:0] REG_ERR_BUCKET = 12'h244;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LEAK = 12'h248;
localparam logic [APB_ADDR_W-1:0] REG_ERR_CLEAR = 12'h24c;
localparam logic [APB_ADDR_W-1:0] REG_ERR_CE_FIRST_ADDR = 12'h250;
localparam logic [APB_ADDR_W-1:0] REG_ERR_CE_LAST_ADDR = 12'h258;
localparam logic [APB_ADDR_W-1:0] REG_ERR_UE_FIRST_ADDR = 12'h260;
localparam logic [APB_ADDR_W-1:0] REG_ERR_UE_LAST_ADDR = 12'h268;
localparam logic [APB_ADDR_W-1:0] REG_ERR_BUCKET_ROW = 12'h270;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h280;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h284;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_COUNT = 12'h288;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_FIXED = 12'h28c;
localparam logic [APB_ADDR_W-1:0] REG_CBC_CTRL = 12'h290;
localparam logic [APB_ADDR_W-1:0] REG_CBC_HIT = 12'h2a0;
localparam logic [APB_ADDR_W-1:0] REG_CBC_MISS = 12'h2a4;
localparam logic [APB_ADDR_W-1:0] REG_CBC_FILL = 12'h2a8;
localparam logic [APB_ADDR_W-1:0] REG_CBC_WB = 12'h2ac;
localparam logic [31:0] CBC_FLUSH = 32'h0000_0001;
localparam logic [31:0] CBC_CLEAR = 32'h0000_0002;
localparam logic [31:0] CBC_BUSY = 32'h0000_0100;

localparam logic [31:0] IRQ_ECC_CE = 32'h0000_0020;
localparam logic [31:0] IRQ_ECC_UE = 32'h0000_0040;
localparam logic [31:0] IRQ_ECC_BUCKET = 32'h0000_0080;
localparam logic [31:0] ERR_ADDR_VALID = 32'h8000_0000;

// the log is read this long after the R beat of the decode that fills it
localparam int unsigned LOG_SETTLE = 40;

// write-backs and held writes reach the device within the age cap
localparam int unsigned DRAIN_CYCLES = 2000;

typedef struct {
  int unsigned pc;
  int unsigned bank;
  int unsigned row;
  int unsigned slot;
} ecc_line_t;

int unsigned ecc_used_rows[longint unsigned];
logic [AXI_ID_W-1:0] ecc_next_id = 16'h0e00;

function automatic logic [AXI_ID_W-1:0] ecc_id();
  ecc_next_id = (ecc_next_id == 16'h0eff) ? 16'h0e00 : ecc_next_id + 1;
  return ecc_next_id;
endfunction

// a row no earlier step of the test used, so none of its check bursts is cached
function automatic ecc_line_t fresh_line(int unsigned pc, int slot = -1);
  ecc_line_t line;
  line.pc = pc;
  do begin
    line.bank = $urandom_range(NUM_BANKS - 1);
    line.row  = $urandom_range((1 << ROW_BITS) - 1, 1);
  end while (ecc_used_rows.exists(
      row_id(pc, line.bank, line.row)
  ));
  ecc_used_rows[row_id(pc, line.bank, line.row)] = 1;
  line.slot = (slot < 0) ? $urandom_range(DATA_SLOTS - 1) : slot;
  return line;
endfunction

// another line of the same check group
function automatic ecc_line_t group_mate(ecc_line_t line);
  ecc_line_t mate;
  mate = line;
  mate.slot = (line.slot & ~32'd3) | ((line.slot + 1 + $urandom_range(2)) % 4);
  return mate;
endfunction

function automatic logic [AXI_ADDR_W-1:0] addr_of(ecc_line_t line);
  return line_addr(line.pc, line.bank, line.row, line.slot);
endfunction

function automatic longint unsigned key_of(ecc_line_t line);
  return line_key(line.pc, line.bank, line.row, line.slot);
endfunction

function automatic logic [31:0] err_addr(ecc_line_t line, int unsigned word);
  return ERR_ADDR_VALID | (32'(line.pc) << 29) | (32'(line.bank) << 24) | (32'(line.row) << 8) |
      (32'(line.slot) << 3) | 32'(word);
endfunction

function automatic logic [31:0] bucket_row(ecc_line_t line);
  return ERR_ADDR_VALID | (32'(line.pc) << 29) | (32'(line.bank) << 24) | (32'(line.row) << 8);
endfunction

function automatic string line_name(ecc_line_t line);
  return $sformatf("pc%0d bank %0d row %0d slot %0d", line.pc, line.bank, line.row, line.slot);
endfunction

function automatic int unsigned data_reads(int unsigned pc);
  return int'(rd_count[pc] - check_rd_count[pc]);
endfunction

// data bursts written with at least one byte enable
function automatic int unsigned data_writes(int unsigned pc);
  return int'(data_wr_count[pc]);
endfunction

// steps
task automatic ecc_drain();
  wait_idle();
  wait_cycles(DRAIN_CYCLES);
endtask

task automatic ecc_start();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  wait_init();
  reg_write(REG_ERR_CLEAR, 32'h1);
  reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
endtask

task automatic ecc_preload(ecc_line_t line, output logic [LINE_W-1:0] data);
  data = random_data();
  preload_line(line.pc, line.bank, line.row, line.slot, data);
endtask

// one full-line read, its data and response taken off R
task automatic ecc_read(ecc_line_t line, output logic [LINE_W-1:0] data, output logic [1:0] resp,
                        output logic user);
  logic [AXI_ID_W-1:0] id;
  id = ecc_id();
  read_line(id, addr_of(line));
  do @(posedge clk); while (!(rvalid && rready && rid == id));
  data = rdata;
  resp = rresp;
  user = ruser;
endtask

task automatic ecc_read_expect(ecc_line_t line, logic [LINE_W-1:0] expected, bit slverr,
                               string what);
  logic [LINE_W-1:0] data;
  logic [1:0] resp;
  logic user;
  ecc_read(line, data, resp, user);
  if (slverr) begin
    if (resp !== AXI_RESP_SLVERR || user !== 1'b1) begin
      test_fail($sformatf(
                "%s: %s read resp %0d ruser %0b, expected SLVERR with ruser",
                what,
                line_name(
                    line
                ),
                resp,
                user
                ));
    end
  end else if (resp !== AXI_RESP_OKAY || user !== 1'b0 || data !== expected) begin
    test_fail($sformatf(
              "%s: %s read resp %0d ruser %0b data %s, expected OKAY and the written data",
              what,
              line_name(
                  line
              ),
              resp,
              user,
              data === expected ? "right" : "wrong"
              ));
  end
endtask

task automatic ecc_write(ecc_line_t line, logic [LINE_W-1:0] data, logic [LINE_BYTES-1:0] strb);
  write_line_data(ecc_id(), addr_of(line), data, strb);
endtask

task automatic expect_counts(int unsigned ce, int unsigned ue, string what);
  logic [31:0] value;
  reg_read(REG_ERR_COUNT, value);
  if (value[15:0] != ce || value[31:16] != ue) begin
    test_fail($sformatf(
              "%s: ERR_COUNT has %0d correctable and %0d uncorrectable, expected %0d and %0d",
              what,
              value[15:0],
              value[31:16],
              ce,
              ue
              ));
  end
endtask

task automatic read_counts(output int unsigned ce, output int unsigned ue);
  logic [31:0] value;
  reg_read(REG_ERR_COUNT, value);
  ce = value[15:0];
  ue = value[31:16];
endtask

task automatic expect_record(logic [APB_ADDR_W-1:0] addr, logic [31:0] location, logic [7:0] synd,
                             string what);
  logic [31:0] seen_addr;
  logic [31:0] seen_synd;
  reg_read(addr, seen_addr);
  reg_read(addr + 4, seen_synd);
  if (seen_addr !== location || seen_synd !== {24'h0, synd}) begin
    test_fail($sformatf(
              "%s: record at %h reads %h syndrome %h, expected %h syndrome %02h",
              what,
              addr,
              seen_addr,
              seen_synd,
              location,
              synd
              ));
  end
endtask

task automatic expect_irq(logic [31:0] mask, logic [31:0] expected, string what);
  logic [31:0] status;
  reg_read(REG_IRQ_STATUS, status);
  if ((status & mask) !== expected) begin
    test_fail($sformatf("%s: IRQ_STATUS %h, expected %h under mask %h", what, status, expected, mask
              ));
  end
endtask

// the device holds the line and the check bytes of the reference code
task automatic expect_device_line(ecc_line_t line, logic [LINE_W-1:0] expected, string what);
  logic [LINE_W-1:0] data;
  logic [63:0] checks;
  data   = peek_device_line(line.pc, line.bank, line.row, line.slot);
  checks = peek_device_checks(line.pc, line.bank, line.row, line.slot);
  if (data !== expected)
    test_fail($sformatf("%s: %s data differs on the device", what, line_name(line)));
  if (checks !== line_check_bytes(expected)) begin
    test_fail($sformatf(
              "%s: %s check bytes %h on the device, expected %h",
              what,
              line_name(
                  line
              ),
              checks,
              line_check_bytes(
                  expected
              )
              ));
  end
endtask

task automatic mark_ue(ecc_line_t line, logic [7:0] words);
  if (!u_sb.u_mem.quiet(key_of(line), u_sb.oldest_ar())) begin
    test_fail($sformatf(
              "%s has writes in flight and cannot take a sticky double flip", line_name(line)));
  end
  u_sb.u_mem.mark_ue(key_of(line), words);
endtask

function automatic logic [LINE_BYTES-1:0] word_strobes(logic [7:0] words);
  logic [LINE_BYTES-1:0] strb;
  for (int w = 0; w < 8; w++) strb[w*8+:8] = {8{words[w]}};
  return strb;
endfunction

// strobes of one class: 0 whole words, 1 partial words, 2 none, 3 mixed
function automatic logic [LINE_BYTES-1:0] class_strobes(int unsigned kind);
  logic [LINE_BYTES-1:0] strb;
  logic [7:0] bytes;
  int unsigned full;
  int unsigned part;
  strb = '0;
  case (kind)
    0: begin
      strb = word_strobes(8'($urandom()) | (8'h1 << $urandom_range(7)));
    end
    1: begin
      for (int w = 0; w < 8; w++) begin
        do bytes = 8'($urandom()); while (bytes == 8'hff);
        strb[w*8+:8] = bytes;
      end
      do bytes = 8'($urandom()); while (bytes == 8'hff || bytes == 8'h00);
      strb[$urandom_range(7)*8+:8] = bytes;
    end
    2: strb = '0;
    default: begin
      full = $urandom_range(7);
      do part = $urandom_range(7); while (part == full);
      for (int w = 0; w < 8; w++) begin
        case ($urandom_range(
            2
        ))
          0: strb[w*8+:8] = 8'hff;
          1: strb[w*8+:8] = 8'($urandom());
          default: strb[w*8+:8] = 8'h00;
        endcase
      end
      strb[full*8+:8] = 8'hff;
      do bytes = 8'($urandom()); while (bytes == 8'hff || bytes == 8'h00);
      strb[part*8+:8] = bytes;
    end
  endcase
  return strb;
endfunction

function automatic bit has_partial_word(logic [LINE_BYTES-1:0] strb);
  for (int w = 0; w < 8; w++) if (strb[w*8+:8] != 8'h00 && strb[w*8+:8] != 8'hff) return 1'b1;
  return 1'b0;
endfunction

function automatic logic [7:0] two_columns(int unsigned first, int unsigned second);
  return hsiao_column(first) ^ hsiao_column(second);
endfunction

// the reference code against the examples and rules of the code's definition
task automatic test_ecc_code();
  logic [7:0] columns[72];
  logic [63:0] data;
  logic [63:0] fixed;
  logic [7:0] synd;
  hsiao_result_e kind;
  ecc_line_t line;
  logic [LINE_W-1:0] written;
  int unsigned weight_five;
  int unsigned lines;
  if (!$value$plusargs("LINES=%d", lines)) lines = 16;
  if (hsiao_column(
          0
      ) !== 8'h07 || hsiao_column(
          1
      ) !== 8'h0b || hsiao_column(
          5
      ) !== 8'h83 || hsiao_column(
          6
      ) !== 8'h0d || hsiao_column(
          55
      ) !== 8'he0 || hsiao_column(
          56
      ) !== 8'h1f || hsiao_column(
          63
      ) !== 8'h8f) begin
    test_fail("reference code: a data column differs from the examples of the code");
  end
  weight_five = 0;
  for (int j = 0; j < 64; j++) begin
    columns[j] = hsiao_column(j);
    if ($countones(columns[j]) == 5) weight_five++;
  end
  for (int i = 0; i < 8; i++) columns[64+i] = 8'h1 << i;
  if (weight_five != 8) test_fail("reference code: expected eight columns of weight five");
  for (int a = 0; a < 72; a++) begin
    for (int b = a + 1; b < 72; b++) begin
      if (columns[a] == columns[b])
        test_fail($sformatf("reference code: columns %0d and %0d", a, b));
    end
  end

  // every single flip is corrected and every double flip detected
  for (int trial = 0; trial < 40; trial++) begin
    data = {$urandom(), $urandom()};
    if (hsiao_decode(data, hsiao_encode(data), fixed, synd) != HSIAO_CLEAN || synd != 0)
      test_fail("reference code: a code word does not decode clean");
    for (int a = 0; a < 72; a++) begin
      logic [63:0] bad;
      logic [ 7:0] check;
      bad   = data;
      check = hsiao_encode(data);
      if (a < 64) bad[a] = ~bad[a];
      else check[a-64] = ~check[a-64];
      kind = hsiao_decode(bad, check, fixed, synd);
      if (fixed !== data || synd !== columns[a] ||
          kind != (a < 64 ? HSIAO_DATA_FIXED : HSIAO_CHECK_FIXED)) begin
        test_fail($sformatf("reference code: single flip of bit %0d not corrected", a));
      end
      if (trial < 4) begin
        for (int b = a + 1; b < 72; b++) begin
          logic [63:0] worse;
          logic [ 7:0] check2;
          worse  = bad;
          check2 = check;
          if (b < 64) worse[b] = ~worse[b];
          else check2[b-64] = ~check2[b-64];
          if (hsiao_decode(worse, check2, fixed, synd) != HSIAO_UNCORRECTABLE) begin
            test_fail($sformatf("reference code: double flip of bits %0d and %0d not detected", a, b
                      ));
          end
        end
      end
    end
    if (hsiao_decode(data, hsiao_poison(data), fixed, synd) != HSIAO_UNCORRECTABLE || synd != 8'hff)
      test_fail("reference code: a poisoned check byte is not uncorrectable");
  end
  if (hsiao_encode('0) !== 8'h00) test_fail("reference code: zero is not a code word");

  // the controller writes the same check bytes
  ecc_start();
  for (int n = 0; n < int'(lines); n++) begin
    line = fresh_line(n % 2);
    written = random_data();
    ecc_write(line, written, '1);
    ecc_drain();
    expect_device_line(line, written, "check bytes written by the controller");
    ecc_read_expect(line, written, 1'b0, "read of a written line");
  end
  expect_counts(0, 0, "clean lines");
endtask

// every class of strobes over known old data, then the whole line read back and the device checked
task automatic test_ecc_strobes();
  ecc_line_t line;
  logic [LINE_W-1:0] old_data;
  logic [LINE_W-1:0] new_data;
  logic [LINE_W-1:0] expected;
  logic [LINE_BYTES-1:0] strb;
  int unsigned reads_before;
  int unsigned writes_before;
  int unsigned reads_seen;
  int unsigned writes_seen;
  int unsigned rounds;
  int unsigned groups;
  string names[4] = '{"whole words", "partial words", "no strobes", "mixed"};
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 48;
  if (!$value$plusargs("GROUPS=%d", groups)) groups = 8;
  ecc_start();
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned kind;
    kind = round % 4;
    line = fresh_line(round / 4 % 2);
    ecc_preload(line, old_data);
    new_data = random_data();
    strb = class_strobes(kind);
    expected = merge_line(old_data, new_data, strb);
    reads_before = data_reads(line.pc);
    writes_before = data_writes(line.pc);
    ecc_write(line, new_data, strb);
    ecc_drain();
    reads_seen  = data_reads(line.pc) - reads_before;
    writes_seen = data_writes(line.pc) - writes_before;
    if (!has_partial_word(strb) && reads_seen != 0) begin
      test_fail($sformatf(
                "%s: %s write read the line %0d times, expected no read",
                names[kind],
                line_name(
                    line
                ),
                reads_seen
                ));
    end
    if (has_partial_word(strb) && reads_seen < 2) begin
      test_fail($sformatf(
                "%s: %s partial write issued %0d data reads, expected a read of the line",
                names[kind],
                line_name(
                    line
                ),
                reads_seen
                ));
    end
    if (strb == '0 && writes_seen != 0) begin
      test_fail($sformatf(
                "%s: %s write without strobes issued %0d data writes",
                names[kind],
                line_name(
                    line
                ),
                writes_seen
                ));
    end
    expect_device_line(line, expected, names[kind]);
    ecc_read_expect(line, expected, 1'b0, names[kind]);
  end

  // all classes back to back on lines of one group, read while the writes are queued
  for (int round = 0; round < int'(groups); round++) begin
    ecc_line_t group[4];
    logic [LINE_W-1:0] expect_group[4];
    group[0] = fresh_line(round % 2, 4 * $urandom_range(6));
    for (int s = 1; s < 4; s++) begin
      group[s] = group[0];
      group[s].slot = group[0].slot + s;
    end
    for (int s = 0; s < 4; s++) ecc_preload(group[s], expect_group[s]);
    for (int s = 0; s < 4; s++) begin
      new_data = random_data();
      strb = class_strobes((s + round) % 4);
      expect_group[s] = merge_line(expect_group[s], new_data, strb);
      ecc_write(group[s], new_data, strb);
      read_line(ecc_id(), addr_of(group[(s+1)%4]));
    end
    for (int s = 0; s < 4; s++) read_line(ecc_id(), addr_of(group[s]));
    ecc_drain();
    for (int s = 0; s < 4; s++) expect_device_line(group[s], expect_group[s], "one group");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "strobe classes");
endtask

// correctable flips of data and check bits, sticky and transient, with their records
task automatic test_ecc_correctable();
  ecc_line_t line;
  ecc_line_t first_line;
  logic [LINE_W-1:0] data;
  int unsigned word;
  int unsigned bit_index;
  int unsigned first_word;
  logic [7:0] first_synd;
  int unsigned events;
  int unsigned applied;
  ecc_start();
  events = 0;
  for (int round = 0; round < 24; round++) begin
    bit sticky;
    bit on_check;
    logic [7:0] synd;
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    word = $urandom_range(7);
    sticky = round % 3 != 2;
    on_check = round % 4 == 1;
    applied = transient_flips_applied();
    if (on_check) begin
      bit_index = $urandom_range(7);
      flip_check(line.pc, line.bank, line.row, line.slot, word, bit_index, -1, sticky);
      synd = 8'h1 << bit_index;
    end else begin
      bit_index = (round < 8) ? (round * 8 + $urandom_range(7)) : $urandom_range(63);
      flip_data(line.pc, line.bank, line.row, line.slot, word, bit_index, -1, sticky);
      synd = hsiao_column(bit_index);
    end
    ecc_read_expect(line, data, 1'b0, "correctable flip");
    wait_cycles(LOG_SETTLE);
    events++;
    if (!sticky && transient_flips_applied() != applied + 1) begin
      test_fail($sformatf("%s: the transient flip was not read", line_name(line)));
    end
    if (events == 1) begin
      first_line = line;
      first_word = word;
      first_synd = synd;
    end
    expect_counts(events, 0, $sformatf(
                  "%s flip of %s bit %0d",
                  sticky ? "sticky" : "transient",
                  on_check ? "check" : "data",
                  bit_index
                  ));
    expect_record(REG_ERR_CE_LAST_ADDR, err_addr(line, word), synd, "last correctable record");
    expect_record(REG_ERR_CE_FIRST_ADDR, err_addr(first_line, first_word), first_synd,
                  "first correctable record");
    expect_irq(IRQ_ECC_CE | IRQ_ECC_UE, IRQ_ECC_CE, "after a correctable error");
    reg_write(REG_IRQ_STATUS, IRQ_ECC_CE);
    expect_irq(IRQ_ECC_CE, 32'h0, "ECC_CE cleared");

    // a sticky flip is seen again and a transient data flip is gone; a transient check flip
    // stays in the cached check burst, so its count is taken as found
    ecc_read_expect(line, data, 1'b0, "second read");
    wait_cycles(LOG_SETTLE);
    if (sticky) events++;
    if (!sticky && on_check) begin
      int unsigned ue;
      read_counts(events, ue);
    end
    expect_counts(events, 0, "second read");
  end

  // two corrected words name the lower one
  line = fresh_line(1);
  ecc_preload(line, data);
  flip_data(line.pc, line.bank, line.row, line.slot, 6, 17, -1, 1'b1);
  flip_data(line.pc, line.bank, line.row, line.slot, 2, 40, -1, 1'b1);
  ecc_read_expect(line, data, 1'b0, "two corrected words");
  wait_cycles(LOG_SETTLE);
  events++;
  expect_counts(events, 0, "two corrected words give one event");
  expect_record(REG_ERR_CE_LAST_ADDR, err_addr(line, 2), hsiao_column(40), "lowest corrected word");
  expect_record(REG_ERR_UE_FIRST_ADDR, 32'h0, 8'h0, "no uncorrectable record");

  // the clear empties counts and records
  reg_write(REG_ERR_CLEAR, 32'h1);
  expect_counts(0, 0, "after ERR_CLEAR");
  expect_record(REG_ERR_CE_FIRST_ADDR, 32'h0, 8'h0, "first record after ERR_CLEAR");
  expect_record(REG_ERR_CE_LAST_ADDR, 32'h0, 8'h0, "last record after ERR_CLEAR");
  ecc_read_expect(line, data, 1'b0, "after ERR_CLEAR");
  wait_cycles(LOG_SETTLE);
  expect_counts(1, 0, "first event after ERR_CLEAR");
  expect_record(REG_ERR_CE_FIRST_ADDR, err_addr(line, 2), hsiao_column(40),
                "first record after ERR_CLEAR");
endtask

// uncorrectable flips: SLVERR with ruser on every beat, a record, and clean after a full write
task automatic test_ecc_uncorrectable();
  ecc_line_t line;
  ecc_line_t first_line;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] new_data;
  int unsigned word;
  int unsigned first_word;
  int unsigned a;
  int unsigned b;
  logic [7:0] synd;
  logic [7:0] first_synd;
  int unsigned events;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  ecc_start();
  events = 0;
  for (int round = 0; round < int'(rounds); round++) begin
    bit on_check;
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    word = $urandom_range(7);
    on_check = round % 4 == 3;
    a = on_check ? $urandom_range(7) : $urandom_range(63);
    do b = on_check ? $urandom_range(7) : $urandom_range(63); while (b == a);
    if (on_check) begin
      flip_check(line.pc, line.bank, line.row, line.slot, word, a, b, 1'b1);
      synd = (8'h1 << a) | (8'h1 << b);
    end else begin
      flip_data(line.pc, line.bank, line.row, line.slot, word, a, b, 1'b1);
      synd = two_columns(a, b);
    end
    mark_ue(line, 8'h1 << word);
    ecc_read_expect(line, data, 1'b1, "sticky double flip");

    // a narrow burst over the line answers SLVERR on each beat; the scoreboard checks them
    u_axi.push_ar(make_cmd(
                  ecc_id(), addr_of(line) + AXI_ADDR_W'(8 * $urandom_range(3)), 3, 3, AXI_BURST_INCR
                  ));
    wait_idle();
    wait_cycles(LOG_SETTLE);
    events += 2;
    if (events == 2) begin
      first_line = line;
      first_word = word;
      first_synd = synd;
    end
    expect_counts(0, events, "one event per uncorrectable read");
    expect_record(REG_ERR_UE_LAST_ADDR, err_addr(line, word), synd, "last uncorrectable record");
    expect_record(REG_ERR_UE_FIRST_ADDR, err_addr(first_line, first_word), first_synd,
                  "first uncorrectable record");
    expect_irq(IRQ_ECC_CE | IRQ_ECC_UE, IRQ_ECC_UE, "after an uncorrectable error");
    reg_write(REG_IRQ_STATUS, IRQ_ECC_UE);

    // a write of the whole word makes the line clean again
    new_data = random_data();
    if (round % 2 == 0) begin
      ecc_write(line, new_data, word_strobes(8'h1 << word));
      data = merge_line(data, new_data, word_strobes(8'h1 << word));
    end else begin
      ecc_write(line, new_data, '1);
      data = new_data;
    end
    wait_idle();
    ecc_read_expect(line, data, 1'b0, "after a full write of the word");
    ecc_drain();
    expect_device_line(line, data, "after a full write of the word");
    expect_counts(0, events, "clean after the write");
  end
  if (u_sb.poison_predicted < rounds) begin
    test_fail(
        $sformatf(
        "scoreboard saw %0d poisoned lines, expected at least %0d", u_sb.poison_predicted, rounds));
  end
endtask

// a transient double flip is uncorrectable once and clean on the re-read by the same entry
task automatic test_ecc_retry();
  ecc_line_t line;
  logic [LINE_W-1:0] data;
  int unsigned word;
  int unsigned applied;
  int unsigned reads_before;
  int unsigned check_before;
  int unsigned ce;
  int unsigned ue;
  int unsigned rounds;
  int unsigned rmw_rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  if (!$value$plusargs("RMW_ROUNDS=%d", rmw_rounds)) rmw_rounds = 8;
  ecc_start();
  for (int round = 0; round < int'(rounds); round++) begin
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    word = $urandom_range(7);
    applied = transient_flips_applied();
    reads_before = data_reads(line.pc);
    check_before = int'(check_rd_count[line.pc]);
    if (round % 4 == 3) begin
      flip_check(line.pc, line.bank, line.row, line.slot, word, 1, 6, 1'b0);
    end else begin
      flip_data(line.pc, line.bank, line.row, line.slot, word, $urandom_range(31),
                32 + $urandom_range(31), 1'b0);
    end

    // a sticky single flip in another word is corrected on the re-read
    if (round % 2 == 1) begin
      flip_data(line.pc, line.bank, line.row, line.slot, (word + 3) % 8, 9, -1, 1'b1);
    end
    ecc_read_expect(line, data, 1'b0, "transient double flip");
    wait_cycles(LOG_SETTLE);
    if (transient_flips_applied() != applied + 1) begin
      test_fail($sformatf("%s: the transient flip was not read", line_name(line)));
    end
    if (data_reads(line.pc) - reads_before < 4) begin
      test_fail($sformatf(
                "%s: %0d data reads, expected the line read twice",
                line_name(
                    line
                ),
                data_reads(
                    line.pc
                ) - reads_before
                ));
    end
    if (int'(check_rd_count[line.pc]) - check_before < 2) begin
      test_fail($sformatf(
                "%s: check burst read %0d times, expected again for the re-read",
                line_name(
                    line
                ),
                int'(check_rd_count[line.pc]) - check_before
                ));
    end
    read_counts(ce, ue);
    if (ue != 0)
      test_fail($sformatf("%s: the first read of a retried line was logged", line_name(line)));
    if (ce != (round + 1) / 2) begin
      test_fail($sformatf(
                "%s: %0d correctable events, expected %0d from the re-reads alone",
                line_name(
                    line
                ),
                ce,
                (round + 1) / 2
                ));
    end
    if (round % 2 == 1) begin
      expect_record(REG_ERR_CE_LAST_ADDR, err_addr(line, (word + 3) % 8), hsiao_column(9),
                    "re-read correctable record");
    end
  end

  // a read-modify-write whose first read meets a transient double flip writes the clean line
  for (int round = 0; round < int'(rmw_rounds); round++) begin
    logic [LINE_W-1:0] new_data;
    logic [LINE_BYTES-1:0] strb;
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    word = $urandom_range(7);
    applied = transient_flips_applied();
    flip_data(line.pc, line.bank, line.row, line.slot, word, 2, 61, 1'b0);
    new_data = random_data();
    strb = class_strobes(1);
    ecc_write(line, new_data, strb);
    data = merge_line(data, new_data, strb);
    ecc_drain();
    if (transient_flips_applied() != applied + 1) begin
      test_fail($sformatf("%s: the read-modify-write did not read the flip", line_name(line)));
    end
    expect_device_line(line, data, "read-modify-write retried over a transient flip");
    ecc_read_expect(line, data, 1'b0, "after a retried read-modify-write");
  end
  wait_cycles(LOG_SETTLE);
  read_counts(ce, ue);
  if (ue != 0) test_fail($sformatf("%0d uncorrectable events from retried reads", ue));
endtask

// DR-7: an uncorrectable read-modify-write answers B with OKAY, poisons what it cannot correct
// and raises ECC_UE; a retried read keeps its place ahead of a later write to its line
task automatic test_ecc_dr7();
  ecc_line_t line;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] new_data;
  logic [LINE_W-1:0] device;
  logic [LINE_BYTES-1:0] strb;
  logic [63:0] checks;
  int unsigned word;
  int unsigned other;
  int unsigned events;
  int unsigned rounds;
  int unsigned retry_rounds;
  logic [7:0] synd;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  if (!$value$plusargs("RETRY_ROUNDS=%d", retry_rounds)) retry_rounds = 16;
  ecc_start();
  events = 0;
  for (int round = 0; round < int'(rounds); round++) begin
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    word = $urandom_range(7);
    flip_data(line.pc, line.bank, line.row, line.slot, word, 3, 44, 1'b1);
    synd = two_columns(3, 44);
    mark_ue(line, 8'h1 << word);

    // partial strobes in the flipped word, or in another word only
    new_data = random_data();
    strb = '0;
    if (round % 2 == 0) begin
      strb[word*8+$urandom_range(7)] = 1'b1;
    end else begin
      other = (word + 1 + $urandom_range(6)) % 8;
      strb[other*8+:8] = 8'h0f;
    end
    ecc_write(line, new_data, strb);
    wait_idle();
    ecc_drain();
    events++;
    expect_counts(0, events, "read-modify-write over uncorrectable data");
    expect_record(REG_ERR_UE_LAST_ADDR, err_addr(line, word), synd, "read-modify-write record");
    expect_irq(IRQ_ECC_UE, IRQ_ECC_UE, "read-modify-write over uncorrectable data");
    reg_write(REG_IRQ_STATUS, IRQ_ECC_UE);

    // the word is stored poisoned, the others are written with their own check bytes
    device = peek_device_line(line.pc, line.bank, line.row, line.slot);
    checks = peek_device_checks(line.pc, line.bank, line.row, line.slot);
    if (checks[word*8+:8] !== hsiao_poison(device[word*64+:64])) begin
      test_fail($sformatf(
                "%s: word %0d check byte %02h, expected poisoned %02h",
                line_name(
                    line
                ),
                word,
                checks[word*8+:8],
                hsiao_poison(
                    device[word*64+:64]
                )
                ));
    end
    data = merge_line(data, new_data, strb);
    for (int w = 0; w < 8; w++) begin
      if (w != word && (device[w*64+:64] !== data[w*64+:64] || checks[w*8+:8] !== hsiao_encode(
              data[w*64+:64]
          ))) begin
        test_fail($sformatf("%s: word %0d not written back with its check byte", line_name(line), w
                  ));
      end
    end

    // reads stay SLVERR until the word is written whole
    ecc_read_expect(line, data, 1'b1, "poisoned word");
    wait_cycles(LOG_SETTLE);
    events++;
    expect_record(REG_ERR_UE_LAST_ADDR, err_addr(line, word), 8'hff, "read of a poisoned word");
    new_data = random_data();
    strb = word_strobes(8'h1 << word);
    if (round % 3 == 0) begin
      // a partial write of the poisoned word keeps it poisoned
      ecc_write(line, new_data, word_strobes(8'h1 << word) & {8{8'h7f}});
      wait_idle();
      ecc_read_expect(line, data, 1'b1, "poisoned word after a partial write");
      wait_cycles(LOG_SETTLE);
      events += 2;
    end
    ecc_write(line, new_data, strb);
    data = merge_line(data, new_data, strb);
    wait_idle();
    ecc_read_expect(line, data, 1'b0, "after the whole word was written");
    wait_cycles(LOG_SETTLE);
    expect_counts(0, events, "poisoned words");
  end

  // a retried read executes before a write to its line inserted after it
  for (int round = 0; round < int'(retry_rounds); round++) begin
    logic [  AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] seen[$];
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    word = $urandom_range(7);
    flip_data(line.pc, line.bank, line.row, line.slot, word, 5, 50, 1'b0);
    id = ecc_id();
    read_line(id, addr_of(line));
    do
    @(posedge clk);
    while (!(phy_col_cmd[line.pc].op inside {COL_RD, COL_RDA} &&
             phy_col_cmd[line.pc].bank == line.bank && phy_col_cmd[line.pc].col == 2 * line.slot));
    new_data = random_data();
    ecc_write(line, new_data, '1);
    collect_r(id, 1, seen);
    if (seen[0] !== data) begin
      test_fail($sformatf(
                "%s: a retried read returned data of a write inserted after it", line_name(line)));
    end
    wait_idle();
    ecc_read_expect(line, new_data, 1'b0, "after the write");
  end
endtask

// DR-3: a write to a line whose read is in flight must not reach the read's decode
task automatic test_ecc_dr3();
  ecc_line_t line;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] new_data;
  logic [LINE_BYTES-1:0] strb;
  ecc_start();
  set_open_page();
  for (int round = 0; round < 48; round++) begin
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] seen[$];
    int unsigned delay;
    line = fresh_line(round % 2);
    ecc_preload(line, data);

    // open the row first in half the rounds, so the write can follow at once
    if (round % 2 == 1) begin
      ecc_line_t mate;
      mate = line;
      mate.slot = (line.slot + 4) % DATA_SLOTS;
      ecc_read_expect(mate, '0, 1'b0, "row opener");
    end
    id = ecc_id();
    read_line(id, addr_of(line));
    do
    @(posedge clk);
    while (!(phy_col_cmd[line.pc].op inside {COL_RD, COL_RDA} && phy_col_cmd[line.pc].bank ==
             line.bank && (phy_col_cmd[line.pc].col == 2 * line.slot ||
                           phy_col_cmd[line.pc].col == 2 * line.slot + 1)));
    delay = $urandom_range(3);
    wait_cycles(delay);
    new_data = random_data();
    strb = (round % 3 == 0) ? word_strobes(8'($urandom()) | 8'h1) : '1;
    ecc_write(line, new_data, strb);
    collect_r(id, 1, seen);
    if (seen[0] !== data) begin
      test_fail($sformatf(
                "%s: a read in flight returned %s instead of the old line",
                line_name(
                    line
                ),
                seen[0] === merge_line(
                    data, new_data, strb
                ) ? "the later write" : "neither line"
                ));
    end
    wait_idle();
    data = merge_line(data, new_data, strb);
    ecc_read_expect(line, data, 1'b0, "after the write");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "no read decoded against newer check bytes");
endtask

// DR-4: a write of whole words deposits and writes back only the check bytes of those words
task automatic test_ecc_dr4();
  ecc_line_t line;
  ecc_line_t mate;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] mate_data;
  logic [LINE_W-1:0] new_data;
  logic [LINE_W-1:0] device;
  logic [LINE_BYTES-1:0] strb;
  logic [7:0] words;
  int unsigned flipped;
  int unsigned events;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 32;
  ecc_start();
  events = 0;
  for (int round = 0; round < int'(rounds); round++) begin
    line = fresh_line(round % 2);
    mate = group_mate(line);
    ecc_preload(line, data);
    ecc_preload(mate, mate_data);
    words = (round < 8) ? 8'h1 << round : 8'($urandom()) | (8'h1 << $urandom_range(7));
    if (words == 8'hff) words = 8'h7f;
    do flipped = $urandom_range(7); while (words[flipped]);

    // a word that is not written keeps a sticky flip and its old check byte
    flip_data(line.pc, line.bank, line.row, line.slot, flipped, 21, -1, 1'b1);
    new_data = random_data();
    strb = word_strobes(words);
    ecc_write(line, new_data, strb);
    data = merge_line(data, new_data, strb);
    if (round % 2 == 0) read_line(ecc_id(), addr_of(line));
    read_line(ecc_id(), addr_of(mate));
    ecc_drain();
    events += (round % 2 == 0) ? 1 : 0;
    device = peek_device_line(line.pc, line.bank, line.row, line.slot);
    if (device[flipped*64+:64] !== (data[flipped*64+:64] ^ (64'h1 << 21))) begin
      test_fail($sformatf("%s: word %0d without strobes was written", line_name(line), flipped));
    end
    device[flipped*64+21] = ~device[flipped*64+21];
    if (device !== data)
      test_fail($sformatf("%s: written words differ on the device", line_name(line)));
    if (peek_device_checks(
            line.pc, line.bank, line.row, line.slot
        ) !== line_check_bytes(
            data
        )) begin
      test_fail($sformatf(
                "%s: check bytes %h on the device after writing words %b, expected %h",
                line_name(
                    line
                ),
                peek_device_checks(
                    line.pc, line.bank, line.row, line.slot
                ),
                words,
                line_check_bytes(
                    data
                )
                ));
    end
    expect_device_line(mate, mate_data, "line of the same group");
    ecc_read_expect(line, data, 1'b0, "after a write of whole words");
    ecc_read_expect(mate, mate_data, 1'b0, "line of the same group");
    events++;
    wait_cycles(LOG_SETTLE);
    expect_counts(events, 0, "only the sticky flips are corrected");
  end
endtask

// the cache probes are sampled only while set, by the tests that read them, before any traffic
bit cache_probes = 1'b0;

// data reads picked while their entry's write-back is queued or in flight (DR-5), and
// write-backs picked while a fill of their entry is still out (MC-2)
int unsigned wb_reads[NUM_PC];
int unsigned wb_picks_over_fill[NUM_PC];

function automatic void write_back_probe(int unsigned pc, col_issue_t pick,
                                         logic [CBC_ENTRIES-1:0] written_back, logic fill_out);
  if (pick.op inside {COL_RD, COL_RDA} && pick.first && !pick.check && written_back[pick.cidx]) begin
    wb_reads[pc]++;
  end
  if (pick.op inside {COL_WR, COL_WRA} && pick.first && pick.check && fill_out) begin
    wb_picks_over_fill[pc]++;
  end
endfunction

// DR-5: a line whose dirty check burst is being written back is read while other groups press
// on the cache
task automatic test_ecc_dr5();
  ecc_line_t line;
  ecc_line_t others[$];
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] scratch;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  cache_probes = 1'b1;
  ecc_start();
  wb_reads = '{default: 0};
  for (int round = 0; round < int'(rounds); round++) begin
    line = fresh_line(round % 2);
    ecc_preload(line, data);
    others.delete();
    for (int g = 0; g < 20; g++) begin
      others.push_back(fresh_line(line.pc, 4 * $urandom_range(6)));
      ecc_preload(others[g], scratch);
    end

    // writes held by the watermark keep the entry dirty until the pressure starts
    reg_write(REG_SCHED_WM, (round % 2 == 0) ? 32'h0008_3c3e : 32'h0008_0818);
    data = random_data();
    ecc_write(line, data, '1);
    for (int g = 0; g < 20; g++) begin
      if (g % 3 == 0) ecc_write(others[g], random_data(), word_strobes(8'($urandom()) | 8'h1));
      else read_line(ecc_id(), addr_of(others[g]));
      if (g % 5 == 4) read_line(ecc_id(), addr_of(line));
    end
    read_line(ecc_id(), addr_of(line));
    wait_idle();
    reg_write(REG_SCHED_WM, 32'h0008_0818);

    // reads close together while the write-backs trickle out
    for (int d = 0; d < 8; d++) begin
      wait_cycles($urandom_range(20));
      read_line(ecc_id(), addr_of(line));
    end
    ecc_drain();
    expect_device_line(line, data, "after eviction");
    ecc_read_expect(line, data, 1'b0, "after eviction");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "no stale check bytes");
  $display("ecc_dr5: %0d and %0d reads picked while their check burst was being written back",
           wb_reads[0], wb_reads[1]);
  if (wb_reads[0] == 0 || wb_reads[1] == 0) begin
    test_fail("ecc_dr5: a pseudo channel read no line while its check burst was written back");
  end
endtask

// MC-1: a write allocates an entry without a fill, and a read of another line of the group needs
// the bytes it did not write
task automatic test_ecc_mc1();
  ecc_line_t line;
  ecc_line_t mate;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] mate_data;
  logic [LINE_W-1:0] new_data;
  logic [LINE_BYTES-1:0] strb;
  ecc_start();
  for (int round = 0; round < 48; round++) begin
    logic [  AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] seen[$];
    line = fresh_line(round % 2);
    mate = group_mate(line);
    ecc_preload(line, data);
    ecc_preload(mate, mate_data);
    new_data = random_data();
    strb = (round % 3 == 0) ? word_strobes(8'($urandom()) | 8'h1) : '1;
    ecc_write(line, new_data, strb);
    data = merge_line(data, new_data, strb);
    wait_cycles(round % 16);
    id = ecc_id();
    read_line(id, addr_of(mate));
    collect_r(id, 1, seen);
    if (seen[0] !== mate_data || rresp !== AXI_RESP_OKAY) begin
      test_fail($sformatf(
                "%s: read after a write to its group's line returned resp %0d and %s data",
                line_name(
                    mate
                ),
                rresp,
                seen[0] === mate_data ? "right" : "wrong"
                ));
    end
    wait_idle();
    ecc_read_expect(line, data, 1'b0, "written line");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "no decode against bytes never filled");
endtask

// read and write latency, with tRTW to match
task automatic latency_timing(int unsigned rl, int unsigned wl, int unsigned wtr);
  cfg_timing_t timing;
  timing = TIMING_DEFAULT;
  timing.rl = 8'(rl);
  timing.wl = 8'(wl);
  timing.trtw = 8'(rl - wl + 2);
  timing.twtr = 8'(wtr);
  timing.txp = 8'(rl + 2);
  program_timing(timing);
  commit_timing(timing, $sformatf("read latency %0d", rl));
endtask

// MC-2: a fill issued before a write-back's write must not bring back the old bytes
task automatic test_ecc_mc2();
  ecc_line_t line;
  ecc_line_t mate;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] mate_data;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 64;
  cache_probes = 1'b1;
  ecc_start();

  // The cache takes picks from the command register, so at the default tRTW the first
  // write-back after a fill reaches it a cycle after the fill returns. A write latency of 6
  // shortens tRTW to 4 and brings the write-back inside the fill.
  latency_timing(TIMING_DEFAULT.rl, 6, TIMING_DEFAULT.twtr);
  wb_picks_over_fill = '{default: 0};
  for (int round = 0; round < int'(rounds); round++) begin
    line = fresh_line(round % 2);
    mate = group_mate(line);
    ecc_preload(line, data);
    ecc_preload(mate, mate_data);

    // write, fill race, then the written line again while the fill may still be out
    for (int step = 0; step < 3; step++) begin
      data = random_data();
      ecc_write(line, data, '1);
      wait_cycles($urandom_range(24));
      read_line(ecc_id(), addr_of(mate));
      wait_cycles($urandom_range(12));
      read_line(ecc_id(), addr_of(line));
    end
    wait_idle();
    for (int d = 0; d < 3; d++) begin
      wait_cycles($urandom_range(40));
      ecc_read_expect(line, data, 1'b0, "written line after fills");
      ecc_read_expect(mate, mate_data, 1'b0, "filled line");
    end
    ecc_drain();
    expect_device_line(line, data, "after the write-back");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "no fill overwrote a newer check byte");
  $display("ecc_mc2: %0d and %0d write-backs picked with a fill of their entry out",
           wb_picks_over_fill[0], wb_picks_over_fill[1]);
  if (wb_picks_over_fill[0] == 0 || wb_picks_over_fill[1] == 0) begin
    test_fail("ecc_mc2: a pseudo channel picked no write-back while a fill of its entry was out");
  end
endtask

// patrol scrub: sticky flips are corrected and written back while the host works on the lines
task automatic test_ecc_scrub();
  ecc_line_t fixed_lines[$];
  ecc_line_t poisoned_line;
  ecc_line_t ue_line;
  ecc_line_t transient_line;
  logic [LINE_W-1:0] transient_data;
  logic [LINE_W-1:0] data[$];
  logic [LINE_W-1:0] poisoned_data;
  logic [LINE_W-1:0] ue_data;
  logic [LINE_W-1:0] untouched;
  logic [LINE_W-1:0] device;
  logic [63:0] checks;
  logic [31:0] value;
  longint start;
  longint elapsed;
  int unsigned interval;
  int unsigned ce;
  int unsigned ue;
  int unsigned passes;
  ecc_start();

  // the walk starts at slot 0 of bank 0, row 0, so the lines sit in the first two banks
  interval = 6;
  for (int n = 0; n < 6; n++) begin
    ecc_line_t line;
    logic [LINE_W-1:0] line_data;
    line.pc   = n % 2;
    line.bank = n / 4;
    line.row  = 0;
    line.slot = 3 + 5 * n;
    line.slot = line.slot % DATA_SLOTS;
    ecc_preload(line, line_data);
    flip_data(line.pc, line.bank, line.row, line.slot, n, 7 * n + 2, -1, 1'b1);
    fixed_lines.push_back(line);
    data.push_back(line_data);
  end

  // a transient double flip met by the scrub is clean on the re-read, so nothing is written
  transient_line = '{pc: 0, bank: 0, row: 0, slot: 27};
  ecc_preload(transient_line, transient_data);
  flip_data(0, 0, 0, 27, 4, 30, 31, 1'b0);

  // one word stays uncorrectable beside a corrected one, and a line with only that
  poisoned_line = '{pc: 1, bank: 1, row: 0, slot: 22};
  ecc_preload(poisoned_line, poisoned_data);
  flip_data(1, 1, 0, 22, 2, 10, 11, 1'b1);
  flip_data(1, 1, 0, 22, 5, 60, -1, 1'b1);
  mark_ue(poisoned_line, 8'h04);
  ue_line = '{pc: 0, bank: 1, row: 0, slot: 25};
  ecc_preload(ue_line, ue_data);
  flip_data(0, 1, 0, 25, 7, 0, 63, 1'b1);
  mark_ue(ue_line, 8'h80);
  untouched = peek_device_line(0, 1, 0, 25);
  reg_expect(REG_SCRUB_INTERVAL, 32'h0000_0400, "SCRUB_INTERVAL reset value");
  reg_expect(REG_SCRUB_COUNT, 32'h0, "SCRUB_COUNT reset value");
  reg_expect(REG_SCRUB_FIXED, 32'h0, "SCRUB_FIXED reset value");
  reg_write(REG_SCRUB_INTERVAL, interval);
  reg_write(REG_SCRUB_CTRL, 32'h1);
  start = cycle;

  // host reads of every flipped line, and whole-word writes to their other words
  for (int pass = 0; pass < 3; pass++) begin
    foreach (fixed_lines[n]) begin
      logic [LINE_W-1:0] new_data;
      logic [7:0] words;
      read_line(ecc_id(), addr_of(fixed_lines[n]));
      words = 8'($urandom()) & ~(8'h1 << n);
      new_data = random_data();
      ecc_write(fixed_lines[n], new_data, word_strobes(words));
      data[n] = merge_line(data[n], new_data, word_strobes(words));
      read_line(ecc_id(), addr_of(fixed_lines[n]));
      wait_cycles($urandom_range(40));
    end
  end
  passes = 0;
  do begin
    wait_cycles(200);
    reg_read(REG_SCRUB_COUNT, value);
  end while (value < 4 * DATA_SLOTS + 40 && cycle - start < 200000);
  reg_write(REG_SCRUB_CTRL, 32'h0);
  elapsed = cycle - start;
  reg_read(REG_SCRUB_COUNT, value);
  if (value < 4 * DATA_SLOTS) begin
    test_fail($sformatf("only %0d scrub entries queued in %0d cycles", value, elapsed));
  end
  if (longint'(value) > elapsed / interval + 2) begin
    test_fail(
        $sformatf(
        "%0d scrub entries queued in %0d cycles at an interval of %0d", value, elapsed, interval));
  end
  ecc_drain();
  reg_expect(REG_SCRUB_FIXED, fixed_lines.size() + 1, "SCRUB_FIXED");
  foreach (fixed_lines[n]) expect_device_line(fixed_lines[n], data[n], "scrubbed line");

  // the uncorrectable word is written back poisoned, the corrected one clean
  device = peek_device_line(1, 1, 0, 22);
  checks = peek_device_checks(1, 1, 0, 22);
  if (checks[2*8+:8] !== hsiao_poison(device[2*64+:64])) begin
    test_fail("scrub: the uncorrectable word was not written back poisoned");
  end
  if (device[5*64+:64] !== poisoned_data[5*64+:64] || checks[5*8+:8] !== hsiao_encode(
          poisoned_data[5*64+:64]
      )) begin
    test_fail("scrub: the corrected word beside an uncorrectable one was not written back");
  end
  if (peek_device_line(0, 1, 0, 25) !== untouched)
    test_fail("scrub: a line with only an uncorrectable word was written");

  if (g_dev[0].u_dev.transient_flip_pending(
          0, 0, 54
      ) || g_dev[0].u_dev.transient_flip_pending(
          0, 0, 55
      )) begin
    test_fail("scrub: the walk did not read the line with a transient flip");
  end
  expect_device_line(transient_line, transient_data, "line scrubbed over a transient flip");

  // reads after the scrub find the lines clean
  read_counts(ce, ue);
  if (ue < 2) test_fail($sformatf("scrub: %0d uncorrectable events logged, expected two", ue));
  foreach (fixed_lines[n]) ecc_read_expect(fixed_lines[n], data[n], 1'b0, "after the scrub");
  ecc_read_expect(poisoned_line, poisoned_data, 1'b1, "poisoned by the scrub");
  ecc_read_expect(ue_line, ue_data, 1'b1, "left by the scrub");
  wait_cycles(LOG_SETTLE);
  expect_counts(ce, ue + 2, "reads after the scrub");

  // an interval of zero acts as one
  reg_read(REG_SCRUB_COUNT, value);
  reg_write(REG_SCRUB_INTERVAL, 32'h0);
  reg_write(REG_SCRUB_CTRL, 32'h1);
  start = cycle;
  wait_cycles(400);
  reg_write(REG_SCRUB_CTRL, 32'h0);
  elapsed = cycle - start;
  begin
    logic [31:0] later;
    reg_read(REG_SCRUB_COUNT, later);
    if (later - value < 4 || longint'(later - value) > elapsed + 2) begin
      test_fail(
          $sformatf(
          "%0d scrub entries queued in %0d cycles with an interval of zero", later - value, elapsed
          ));
    end
  end
endtask

// leaky buckets: threshold, leak, replacement, a threshold of zero and the clear
task automatic bucket_events(ecc_line_t line, logic [LINE_W-1:0] data, int unsigned count);
  for (int n = 0; n < count; n++) ecc_read_expect(line, data, 1'b0, "bucket event");
  wait_cycles(LOG_SETTLE);
endtask

task automatic test_ecc_bucket();
  ecc_line_t line;
  ecc_line_t neighbour;
  ecc_line_t rows[$];
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] neighbour_data;
  logic [LINE_W-1:0] row_data[$];
  logic [31:0] value;
  ecc_start();
  reg_expect(REG_ERR_BUCKET, 32'h8, "ERR_BUCKET reset value");
  reg_expect(REG_ERR_LEAK, 32'h17d7_8400, "ERR_LEAK reset value");
  reg_expect(REG_ERR_BUCKET_ROW, 32'h0, "ERR_BUCKET_ROW reset value");
  reg_write(REG_ERR_LEAK, 32'h0);
  reg_write(REG_ERR_BUCKET, 32'h3);

  // two lines of one row share a bucket
  line = fresh_line(1);
  neighbour = line;
  neighbour.slot = (line.slot + 9) % DATA_SLOTS;
  ecc_preload(line, data);
  ecc_preload(neighbour, neighbour_data);
  flip_data(line.pc, line.bank, line.row, line.slot, 1, 30, -1, 1'b1);
  flip_data(line.pc, line.bank, line.row, neighbour.slot, 4, 2, -1, 1'b1);
  bucket_events(line, data, 1);
  bucket_events(neighbour, neighbour_data, 1);
  expect_irq(IRQ_ECC_BUCKET, 32'h0, "two events under a threshold of three");
  reg_expect(REG_ERR_BUCKET_ROW, 32'h0, "ERR_BUCKET_ROW below the threshold");
  bucket_events(neighbour, neighbour_data, 1);
  expect_irq(IRQ_ECC_BUCKET, IRQ_ECC_BUCKET, "third event of the row");
  reg_expect(REG_ERR_BUCKET_ROW, bucket_row(line), "ERR_BUCKET_ROW");
  reg_write(REG_IRQ_STATUS, IRQ_ECC_BUCKET);

  // the clear empties the table
  reg_write(REG_ERR_CLEAR, 32'h1);
  expect_counts(0, 0, "after ERR_CLEAR");
  bucket_events(line, data, 2);
  expect_irq(IRQ_ECC_BUCKET, 32'h0, "two events after ERR_CLEAR");
  bucket_events(line, data, 1);
  expect_irq(IRQ_ECC_BUCKET, IRQ_ECC_BUCKET, "third event after ERR_CLEAR");
  reg_write(REG_IRQ_STATUS, IRQ_ECC_BUCKET);

  // a leak every 3000 cycles: two events leak away before two more
  reg_write(REG_ERR_CLEAR, 32'h1);
  reg_write(REG_ERR_LEAK, 32'd3000);
  bucket_events(line, data, 2);
  wait_cycles(2 * 3000 + 200);
  bucket_events(line, data, 2);
  expect_irq(IRQ_ECC_BUCKET, 32'h0, "events that leaked away");

  // four events in well under one interval reach three whatever the leak phase
  reg_write(REG_ERR_CLEAR, 32'h1);
  bucket_events(line, data, 4);
  expect_irq(IRQ_ECC_BUCKET, IRQ_ECC_BUCKET, "four quick events with the leak on");
  reg_write(REG_IRQ_STATUS, IRQ_ECC_BUCKET);

  // sixteen rows fill the table, a seventeenth replaces one and starts from zero
  reg_write(REG_ERR_LEAK, 32'h0);
  reg_write(REG_ERR_BUCKET, 32'h2);
  reg_write(REG_ERR_CLEAR, 32'h1);
  for (int n = 0; n < 17; n++) begin
    ecc_line_t other;
    logic [LINE_W-1:0] other_data;
    other = fresh_line(n % 2);
    ecc_preload(other, other_data);
    flip_data(other.pc, other.bank, other.row, other.slot, n % 8, n, -1, 1'b1);
    rows.push_back(other);
    row_data.push_back(other_data);
  end
  for (int n = 0; n < 16; n++) bucket_events(rows[n], row_data[n], 1);
  expect_irq(IRQ_ECC_BUCKET, 32'h0, "sixteen rows with one event each");
  bucket_events(rows[16], row_data[16], 1);
  expect_irq(IRQ_ECC_BUCKET, 32'h0, "first event of a seventeenth row");
  bucket_events(rows[16], row_data[16], 1);
  expect_irq(IRQ_ECC_BUCKET, IRQ_ECC_BUCKET, "second event of the seventeenth row");
  reg_expect(REG_ERR_BUCKET_ROW, bucket_row(rows[16]), "ERR_BUCKET_ROW of the seventeenth row");
  reg_write(REG_IRQ_STATUS, IRQ_ECC_BUCKET);

  // uncorrectable events do not fill a bucket
  reg_write(REG_ERR_CLEAR, 32'h1);
  begin
    ecc_line_t bad;
    logic [LINE_W-1:0] bad_data;
    bad = fresh_line(0);
    ecc_preload(bad, bad_data);
    flip_data(bad.pc, bad.bank, bad.row, bad.slot, 3, 1, 2, 1'b1);
    mark_ue(bad, 8'h08);
    for (int n = 0; n < 4; n++) ecc_read_expect(bad, bad_data, 1'b1, "uncorrectable event");
    wait_cycles(LOG_SETTLE);
    expect_counts(0, 4, "uncorrectable events");
    expect_irq(IRQ_ECC_BUCKET, 32'h0, "uncorrectable events under a threshold of two");
  end
  reg_write(REG_IRQ_STATUS, IRQ_ECC_UE);

  // a threshold of zero never raises the interrupt
  reg_write(REG_ERR_BUCKET, 32'h0);
  reg_write(REG_ERR_CLEAR, 32'h1);
  bucket_events(line, data, 10);
  expect_irq(IRQ_ECC_BUCKET, 32'h0, "threshold of zero");
  reg_read(REG_ERR_BUCKET_ROW, value);
  if (value == bucket_row(line)) test_fail("ERR_BUCKET_ROW took a row under a threshold of zero");
  expect_counts(10, 0, "events under a threshold of zero");
endtask

// records of both classes, both pseudo channels and a line with both classes
task automatic test_ecc_records();
  ecc_line_t lines[$];
  ecc_line_t both;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] both_data;
  ecc_start();
  reg_write(REG_IRQ_ENABLE, IRQ_ECC_CE | IRQ_ECC_UE);
  expect_record(REG_ERR_CE_FIRST_ADDR, 32'h0, 8'h0, "empty first record");
  expect_record(REG_ERR_UE_LAST_ADDR, 32'h0, 8'h0, "empty last record");
  for (int n = 0; n < 4; n++) begin
    ecc_line_t line;
    line = fresh_line(n % 2);
    ecc_preload(line, data);
    flip_data(line.pc, line.bank, line.row, line.slot, 7 - n, 63 - n, -1, 1'b1);
    ecc_read_expect(line, data, 1'b0, "record");
    wait_cycles(LOG_SETTLE);
    if (!irq) test_fail("irq_o low with ECC_CE pending and enabled");
    expect_record(REG_ERR_CE_FIRST_ADDR, err_addr(
                  lines.size() ? lines[0] : line, lines.size() ? 7 : 7 - n), hsiao_column(
                  lines.size() ? 63 : 63 - n), "first record");
    expect_record(REG_ERR_CE_LAST_ADDR, err_addr(line, 7 - n), hsiao_column(63 - n), "last record");
    lines.push_back(line);
  end
  reg_write(REG_IRQ_STATUS, IRQ_ECC_CE);
  wait_cycles(2);
  if (irq) test_fail("irq_o high after ECC_CE was cleared");

  // a line with an uncorrectable and a correctable word gives one event of each class
  both = fresh_line(1);
  ecc_preload(both, both_data);
  flip_data(1, both.bank, both.row, both.slot, 6, 12, 13, 1'b1);
  flip_data(1, both.bank, both.row, both.slot, 3, 33, -1, 1'b1);
  flip_data(1, both.bank, both.row, both.slot, 4, 8, -1, 1'b1);
  mark_ue(both, 8'h40);
  ecc_read_expect(both, both_data, 1'b1, "both classes");
  wait_cycles(LOG_SETTLE);
  expect_counts(5, 1, "a line with both classes");
  expect_record(REG_ERR_CE_LAST_ADDR, err_addr(both, 3), hsiao_column(33), "corrected word");
  expect_record(REG_ERR_UE_FIRST_ADDR, err_addr(both, 6), two_columns(12, 13),
                "uncorrectable word");
  expect_record(REG_ERR_UE_LAST_ADDR, err_addr(both, 6), two_columns(12, 13), "uncorrectable word");
  expect_irq(IRQ_ECC_CE | IRQ_ECC_UE, IRQ_ECC_CE | IRQ_ECC_UE, "both classes");
  reg_write(REG_IRQ_STATUS, IRQ_ECC_CE | IRQ_ECC_UE);

  // events of both pseudo channels in one burst of reads keep their classes apart
  for (int n = 0; n < 4; n++) read_line(ecc_id(), addr_of(lines[n]));
  wait_idle();
  wait_cycles(LOG_SETTLE);
  expect_counts(9, 1, "four more events");
  reg_write(REG_ERR_CLEAR, 32'h1);
  expect_counts(0, 0, "after ERR_CLEAR");
  expect_record(REG_ERR_UE_FIRST_ADDR, 32'h0, 8'h0, "first record after ERR_CLEAR");
  expect_record(REG_ERR_CE_LAST_ADDR, 32'h0, 8'h0, "last record after ERR_CLEAR");
endtask

// a write-back carries only the dirty bytes, so a check byte filled with a flip and left clean in
// the cache never reaches the device
task automatic test_ecc_writeback();
  ecc_line_t line;
  ecc_line_t mate;
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] mate_data;
  logic [LINE_W-1:0] new_data;
  logic [LINE_BYTES-1:0] strb;
  int unsigned word;
  int unsigned rounds;
  longint writes;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  ecc_start();
  for (int round = 0; round < int'(rounds); round++) begin
    line = fresh_line(round % 2);
    mate = group_mate(line);
    ecc_preload(line, data);
    ecc_preload(mate, mate_data);
    word = $urandom_range(7);
    flip_check(line.pc, line.bank, line.row, line.slot, word, $urandom_range(7), -1, 1'b0);
    ecc_read_expect(line, data, 1'b0, "fill with a flipped check byte");
    writes = check_wr_count[line.pc];
    new_data = random_data();
    strb = (round % 2 == 0) ? '1 : word_strobes(8'($urandom()) | 8'h1);
    ecc_write(mate, new_data, strb);
    mate_data = merge_line(mate_data, new_data, strb);
    ecc_drain();
    if (check_wr_count[line.pc] == writes) begin
      test_fail($sformatf("%s: the group's check burst was not written back", line_name(mate)));
    end
    expect_device_line(line, data, "line beside a write-back");
    expect_device_line(mate, mate_data, "written line");
    ecc_read_expect(mate, mate_data, 1'b0, "written line");
  end
endtask

// a read of a line with a queued full-line write takes the write's data, so the old data with a
// corrected and an uncorrectable word is never decoded
task automatic test_ecc_forward();
  ecc_line_t lines[$];
  logic [LINE_W-1:0] data[$];
  logic [LINE_W-1:0] old_data;
  ecc_start();
  reg_write(REG_SCHED_WM, 32'h0008_3c3e);
  for (int n = 0; n < 16; n++) begin
    ecc_line_t   line;
    int unsigned word;
    line = fresh_line(n % 2);
    ecc_preload(line, old_data);
    word = $urandom_range(7);
    flip_data(line.pc, line.bank, line.row, line.slot, word, 4, 40, 1'b1);
    flip_data(line.pc, line.bank, line.row, line.slot, (word + 1) % 8, 12, -1, 1'b1);
    mark_ue(line, 8'h1 << word);
    lines.push_back(line);
    data.push_back(random_data());
    ecc_write(line, data[n], '1);
    wait_idle();
    ecc_read_expect(line, data[n], 1'b0, "read behind a queued full-line write");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "reads answered from queued full-line writes");
  reg_write(REG_SCHED_WM, 32'h0008_0818);
  ecc_drain();
  foreach (lines[n]) expect_device_line(lines[n], data[n], "full-line write over flipped data");
endtask

// more groups than the cache holds, with dirty entries held by the watermark and entries pinned
// by reads whose R is held
task automatic test_ecc_cache_full();
  ecc_line_t lines[$];
  logic [LINE_W-1:0] data[$];
  logic [LINE_W-1:0] new_data;
  logic [LINE_BYTES-1:0] strb;
  ecc_start();
  for (int n = 0; n < 96; n++) begin
    logic [LINE_W-1:0] line_data;
    lines.push_back(fresh_line(n % 2));
    ecc_preload(lines[n], line_data);
    data.push_back(line_data);
  end
  for (int round = 0; round < 3; round++) begin
    reg_write(REG_SCHED_WM, 32'h0008_3c3e);
    u_axi.hold_r = (round != 1);
    for (int n = 0; n < 48; n++) begin
      new_data = random_data();
      strb = class_strobes(n % 4);
      if (round == 2) strb = '1;
      ecc_write(lines[n], new_data, strb);
      data[n] = merge_line(data[n], new_data, strb);
      read_line(ecc_id(), addr_of(lines[48+n]));
      if (n % 4 == 0) read_line(ecc_id(), addr_of(lines[n]));
    end
    wait_cycles(3000);
    u_axi.hold_r = 1'b0;
    wait_idle();
    reg_write(REG_SCHED_WM, 32'h0008_0818);
    for (int n = 0; n < 96; n++) read_line(ecc_id(), addr_of(lines[n]));
    wait_idle();
  end
  ecc_drain();
  foreach (lines[n]) expect_device_line(lines[n], data[n], "after the cache overflowed");
  if (check_wr_count[0] == 0 || check_wr_count[1] == 0) begin
    test_fail("no check burst was written back");
  end
  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "cache overflow");
endtask

// random traffic with transient and sticky flips, backpressure and a reset under traffic; a
// transient check flip can stay in the cache, so its group takes no further flips, which keeps
// every word below three flips in one decode
bit ecc_flipped_line [longint unsigned];
bit ecc_flipped_group[longint unsigned];

function automatic longint unsigned group_tag(ecc_line_t line);
  return (row_id(line.pc, line.bank, line.row) << 3) | longint'(line.slot / 4);
endfunction

// a read that met a transient flip may still retry, so a group takes a new flip only when none
// is pending and none was read recently
localparam longint FLIP_SETTLE = 1500;

function automatic bit group_quiet_for_flip(ecc_line_t line);
  int unsigned first;
  int unsigned cols  [$];
  first = line.slot & ~32'd3;
  cols.push_back(check_column_of(line.slot));
  for (int s = first; s < first + 4; s++) begin
    cols.push_back(2 * s);
    cols.push_back(2 * s + 1);
  end
  foreach (cols[i]) begin
    if (line.pc == 0 && !g_dev[0].u_dev.transient_flip_settled(
            line.bank, line.row, cols[i], FLIP_SETTLE
        ))
      return 0;
    if (line.pc == 1 && !g_dev[1].u_dev.transient_flip_settled(
            line.bank, line.row, cols[i], FLIP_SETTLE
        ))
      return 0;
  end
  return 1;
endfunction

function automatic ecc_line_t line_at(logic [AXI_ADDR_W-1:0] addr);
  ecc_line_t line;
  logic [LINE_ADDR_W-1:0] la;
  la = line_of(addr);
  line.pc = la[0];
  line.slot = {la[3+BANK_W+ROW_BITS+:3], la[2:1]};
  line.bank = 0;
  line.row = 0;
  for (int i = 0; i < BANK_W; i++) line.bank[i] = la[3+i];
  for (int j = 0; j < ROW_BITS; j++) line.row[j] = la[3+BANK_W+j];
  return line;
endfunction

// a line of a page whose slot holds data, or none when the page falls in the holes
function automatic bit pick_line(logic [AXI_ADDR_W-1:0] page, output ecc_line_t line);
  line = line_at(page + AXI_ADDR_W'(64 * $urandom_range(63)));
  return line.slot < DATA_SLOTS;
endfunction

// transient flips anywhere in a line with no sticky flips, at most one pending per group
task automatic random_transient(logic [AXI_ADDR_W-1:0] page);
  ecc_line_t   line;
  int unsigned kind;
  int unsigned word;
  int unsigned a;
  int unsigned b;
  if (!pick_line(page, line) || ecc_flipped_line.exists(key_of(line))) return;
  if (!group_quiet_for_flip(line) || ecc_flipped_group.exists(group_tag(line))) return;
  word = $urandom_range(7);
  a = $urandom_range(63);
  do b = $urandom_range(63); while (b == a);
  kind = $urandom_range(3);
  if (kind >= 2) ecc_flipped_group[group_tag(line)] = 1;
  case (kind)
    0: flip_data(line.pc, line.bank, line.row, line.slot, word, a, -1, 1'b0);
    1: flip_data(line.pc, line.bank, line.row, line.slot, word, a, b, 1'b0);
    2: flip_check(line.pc, line.bank, line.row, line.slot, word, a % 8, -1, 1'b0);
    default: flip_check(line.pc, line.bank, line.row, line.slot, word, a % 8, (a + 1) % 8, 1'b0);
  endcase
endtask

// a sticky single flip, in a line that has none yet and no transient pending in its group
task automatic random_sticky(logic [AXI_ADDR_W-1:0] page);
  ecc_line_t line;
  if (!pick_line(page, line) || ecc_flipped_line.exists(key_of(line))) return;
  if (!group_quiet_for_flip(line) || ecc_flipped_group.exists(group_tag(line))) return;
  ecc_flipped_line[key_of(line)] = 1;
  flip_data(line.pc, line.bank, line.row, line.slot, $urandom_range(7), $urandom_range(63), -1,
            1'b1);
endtask

// a sticky double flip needs the line quiet in the model and its last write on the device
task automatic random_double(logic [AXI_ADDR_W-1:0] page);
  ecc_line_t line;
  longint unsigned key;
  logic [LINE_W-1:0] model;
  logic [LINE_BYTES-1:0] known;
  logic [7:0] ue;
  logic [7:0] unknown;
  logic [LINE_W-1:0] device;
  int unsigned word;
  if (!pick_line(page, line)) return;
  key = key_of(line);
  if (ecc_flipped_line.exists(key) || !group_quiet_for_flip(line)) return;
  if (ecc_flipped_group.exists(group_tag(line))) return;
  if (!u_sb.u_mem.quiet(key, u_sb.oldest_ar())) return;
  u_sb.u_mem.newest(key, model, known, ue, unknown);
  device = peek_device_line(line.pc, line.bank, line.row, line.slot);
  for (int b = 0; b < LINE_BYTES; b++) if (known[b] && device[b*8+:8] !== model[b*8+:8]) return;
  ecc_flipped_line[key] = 1;
  word = $urandom_range(7);
  flip_data(line.pc, line.bank, line.row, line.slot, word, 0, 1 + $urandom_range(62), 1'b1);
  u_sb.u_mem.mark_ue(key, 8'h1 << word);
endtask

task automatic ecc_random_phase(int unsigned count, logic [AXI_ADDR_W-1:0] hot[$]);
  for (int n = 0; n < count; n++) begin
    throttle(24);
    issue_random(random_id(32), ($urandom_range(9) == 0) ? random_page() : hot[$urandom_range(
                 hot.size()-1)], 6, 50);
    case ($urandom_range(
        9
    ))
      0, 1: random_transient(hot[$urandom_range(hot.size()-1)]);
      2: random_sticky(hot[$urandom_range(hot.size()-1)]);
      default: ;
    endcase
  end
endtask

task automatic ecc_random_setup();
  reg_write(REG_ERR_CLEAR, 32'h1);
  reg_write(REG_SCRUB_INTERVAL, 32'd16);
  reg_write(REG_SCRUB_CTRL, 32'h1);
endtask

task automatic test_ecc_random();
  logic [AXI_ADDR_W-1:0] hot[$];
  int unsigned ce;
  int unsigned ue;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  if ($urandom_range(1) == 0) begin
    g_dev[0].u_dev.set_unwritten_zero(1'b0);
    g_dev[1].u_dev.set_unwritten_zero(1'b0);
  end
  wait_init();
  ecc_random_setup();
  // the first page is where the scrub walk starts
  hot.push_back('0);
  for (int i = 0; i < 4; i++) hot.push_back(random_page());
  for (int round = 0; round < int'(rounds); round++) begin
    u_axi.set_gaps(10, 10, 10, 20 + 20 * round, 20 + 20 * round);
    ecc_random_phase(500, hot);
    ecc_drain();
    for (int n = 0; n < 12; n++) random_double(hot[$urandom_range(hot.size()-1)]);
    ecc_random_phase(300, hot);
    wait_idle();
  end

  // a reset in mid-traffic, then traffic again
  fork
    ecc_random_phase(400, hot);
    wait_cycles($urandom_range(2500, 400));
  join_any
  disable fork;
  apply_reset($urandom_range(20, 2));
  wait_init();
  ecc_random_setup();
  u_axi.set_gaps(10, 10, 10, 30, 30);
  ecc_random_phase(500, hot);
  wait_idle();

  // every line of the hot pages read back whole
  foreach (hot[i]) u_axi.push_ar(make_cmd(random_id(8), hot[i], 63, 6, AXI_BURST_INCR));
  wait_idle();
  reg_write(REG_SCRUB_CTRL, 32'h0);
  read_counts(ce, ue);
  $display("ecc random: %0d transient flips read, %0d correctable and %0d uncorrectable events",
           transient_flips_applied(), ce, ue);
  if (transient_flips_applied() == 0) test_fail("no transient flip was read");
endtask

// Eight consecutive lines on both pseudo channels, slots s to s + 3 of one row each, so one
// 512-byte burst covers them all.
task automatic empty_line_group(output ecc_line_t lines[8], output logic [AXI_ADDR_W-1:0] base);
  ecc_line_t   first;
  int unsigned slot;
  slot = 4 * $urandom_range(DATA_SLOTS / 4 - 1);
  do first = fresh_line(0, slot); while (ecc_used_rows.exists(row_id(1, first.bank, first.row)));
  ecc_used_rows[row_id(1, first.bank, first.row)] = 1;
  base = addr_of(first);
  for (int i = 0; i < 8; i++) begin
    lines[i] = first;
    lines[i].pc = i % 2;
    lines[i].slot = slot + i / 2;
    if (addr_of(lines[i]) != base + AXI_ADDR_W'(LINE_BYTES * i)) begin
      test_fail($sformatf("ecc_empty_lines: %s is not line %0d of its burst", line_name(lines[i]), i
                ));
    end
  end
endtask

function automatic longint data_bursts_written();
  return wr_count[0] + wr_count[1] - check_wr_count[0] - check_wr_count[1];
endfunction

// Write lines without strobes cost no command: in bursts mixed with full and partial lines only
// the strobed lines are written, with two bursts each, and bursts of empty lines alone leave the
// pins and the check bursts untouched. Same-line order holds around the empty lines.
task automatic test_ecc_empty_lines();
  ecc_line_t lines[8];
  logic [AXI_ADDR_W-1:0] base;
  logic [LINE_W-1:0] expected[8];
  logic [LINE_W-1:0] data[8];
  logic [LINE_BYTES-1:0] strb[8];
  logic [AXI_DATA_W-1:0] beats[$];
  logic [AXI_STRB_W-1:0] masks[$];
  longint bursts_before;
  longint commands_before[4];
  int unsigned strobed;
  int unsigned empty;
  int unsigned empty_total;
  int unsigned size;
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  ecc_start();
  empty_total = 0;

  // mixed bursts, one beat or two per line
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned before_line;
    int unsigned after_line;
    empty_line_group(lines, base);
    foreach (lines[i]) ecc_preload(lines[i], expected[i]);
    strobed = 0;
    empty   = 0;
    for (int i = 0; i < 8; i++) begin
      int unsigned kind;
      kind = (i == round % 8 || $urandom_range(2) == 0) ? 2 : $urandom_range(3);
      if (kind == 2 && empty >= 6) kind = 0;
      strb[i] = class_strobes(kind);
      data[i] = random_data();
      if (strb[i] == '0) empty++;
      else strobed++;
    end

    // a full write queued ahead of an empty line and one after another
    before_line = round % 8;
    after_line  = (before_line + 1 + $urandom_range(6)) % 8;
    for (int i = 0; i < 8; i++) if (i != before_line && strb[i] == '0) after_line = i;
    ecc_drain();
    bursts_before = data_bursts_written();
    begin
      logic [LINE_W-1:0] first;
      first = random_data();
      write_line_data(ecc_id(), addr_of(lines[before_line]), first, '1);
      expected[before_line] = first;
    end
    size = 6 - $urandom_range(1);
    beats.delete();
    masks.delete();
    for (int n = 0; n < 8 * (LINE_BYTES >> size); n++) begin
      beats.push_back(data[n/(LINE_BYTES>>size)]);
      masks.push_back(strb[n/(LINE_BYTES>>size)]);
    end
    u_axi.write_burst(make_cmd(ecc_id(), base, 8 * (LINE_BYTES >> size) - 1, size, AXI_BURST_INCR),
                      beats, masks);
    for (int i = 0; i < 8; i++) expected[i] = merge_line(expected[i], data[i], strb[i]);
    begin
      logic [LINE_W-1:0] last;
      last = random_data();
      write_line_data(ecc_id(), addr_of(lines[after_line]), last, '1);
      expected[after_line] = last;
    end
    read_line(ecc_id(), addr_of(lines[before_line]));
    ecc_drain();
    if (data_bursts_written() - bursts_before != 2 * (strobed + 2)) begin
      test_fail($sformatf(
                "ecc_empty_lines: %0d data bursts written for %0d strobed and %0d empty lines",
                data_bursts_written() - bursts_before,
                strobed + 2,
                empty
                ));
    end
    empty_total += empty;
    foreach (lines[i]) begin
      expect_device_line(lines[i], expected[i], "ecc_empty_lines");
      ecc_read_expect(lines[i], expected[i], 1'b0, "ecc_empty_lines");
    end
  end

  // bursts of empty lines alone issue nothing at all
  ecc_drain();
  commands_before = '{
      wr_count[0] + wr_count[1],
      rd_count[0] + rd_count[1],
      act_count[0] + act_count[1],
      check_wr_count[0] + check_wr_count[1] + check_rd_count[0] + check_rd_count[1]
  };
  for (int round = 0; round < 24; round++) begin
    empty_line_group(lines, base);
    size = 6 - $urandom_range(2);
    beats.delete();
    masks.delete();
    for (int n = 0; n < 8 * (LINE_BYTES >> size); n++) begin
      beats.push_back(random_data());
      masks.push_back('0);
    end
    u_axi.write_burst(make_cmd(ecc_id(), base, 8 * (LINE_BYTES >> size) - 1, size, AXI_BURST_INCR),
                      beats, masks);
    empty_total += 8;
  end
  wait_idle();
  wait_cycles(200);
  if (commands_before !=
      '{
          wr_count[0] + wr_count[1],
          rd_count[0] + rd_count[1],
          act_count[0] + act_count[1],
          check_wr_count[0] + check_wr_count[1] + check_rd_count[0] + check_rd_count[1]
      }
      ) begin
    test_fail("ecc_empty_lines: bursts of empty lines issued commands");
  end
  $display("ecc_empty_lines: %0d empty lines", empty_total);
endtask

// Self-refresh with patrol scrub at a short interval. Scrub entries go on while the idle
// count runs, none is queued or issued in self-refresh, and the walker resumes after a host
// request ends it.
task automatic test_sr_scrub();
  int unsigned sr_idle;
  int unsigned pd_idle;
  int unsigned interval;
  longint srx_before[NUM_PC];
  longint refreshes[NUM_PC];
  longint sr_commands;
  logic [31:0] scrubs_idle;
  logic [31:0] scrubs_entry;
  logic [31:0] scrubs_exit;
  logic [31:0] scrubs_later;
  bit entered;
  int unsigned rounds;
  if (!$value$plusargs("SCRUB_INTERVAL=%d", interval)) interval = $urandom_range(120, 30);
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  sr_idle = $urandom_range(2000, 1000);
  pd_idle = $urandom_range(60, 16);
  $display("sr_scrub: SCRUB_INTERVAL %0d, PWR_PD_IDLE %0d, PWR_SR_IDLE %0d", interval, pd_idle,
           sr_idle);
  set_device_scale(256);
  set_all_bank_refresh();
  power_setup(1'b1, 1'b1, pd_idle, sr_idle);
  reg_write(REG_SCRUB_INTERVAL, interval);
  reg_write(REG_SCRUB_CTRL, 32'h1);
  wait_init();
  u_axi.set_gaps(10, 10, 10, 10, 10);
  for (int round = 0; round < int'(rounds); round++) begin
    replay_traffic(150, 4, 50);
    wait_idle();
    reg_read(REG_SCRUB_COUNT, scrubs_idle);
    wait_power_entry(1'b1, longint'(sr_idle) + 4 * longint'(TIMING_DEFAULT.trefi) + 2000, entered);
    if (!entered) break;
    check_entry_idle("sr_scrub", sr_idle);
    @(negedge clk);
    if (!(dev_self_refresh(0) && dev_self_refresh(1))) begin
      test_fail("sr_scrub: SRE on the pins but a device is not in self-refresh");
    end
    reg_read(REG_SCRUB_COUNT, scrubs_entry);
    if (scrubs_entry - scrubs_idle < sr_idle / interval / 2) begin
      test_fail($sformatf(
                "sr_scrub: %0d scrub entries in %0d idle cycles at an interval of %0d",
                scrubs_entry - scrubs_idle,
                sr_idle,
                interval
                ));
    end

    // many intervals in self-refresh: no scrub entry, refresh or other command
    for (int pc = 0; pc < NUM_PC; pc++) refreshes[pc] = config_refresh_count[pc];
    sr_commands = power_sr_commands;
    wait_cycles($urandom_range(5 * TIMING_DEFAULT.trefi, 2 * TIMING_DEFAULT.trefi));
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (!dev_self_refresh(pc)) begin
        test_fail($sformatf("sr_scrub: pc%0d left self-refresh with no host request", pc));
      end
      if (config_refresh_count[pc] != refreshes[pc]) begin
        test_fail($sformatf("sr_scrub: pc%0d refreshed in self-refresh", pc));
      end
    end
    if (power_sr_commands != sr_commands) begin
      test_fail(
          $sformatf(
          "sr_scrub: %0d commands other than SRX in self-refresh", power_sr_commands - sr_commands
          ));
    end
    reg_read(REG_SCRUB_COUNT, scrubs_exit);
    if (scrubs_exit != scrubs_entry) begin
      test_fail($sformatf("sr_scrub: %0d scrub entries in self-refresh", scrubs_exit - scrubs_entry
                ));
    end

    // a host request ends it, and scrubbing goes on
    for (int pc = 0; pc < NUM_PC; pc++) srx_before[pc] = srx_count[pc];
    replay_traffic(60, 4, 50);
    wait_idle();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (srx_count[pc] == srx_before[pc]) begin
        test_fail($sformatf("sr_scrub: no SRX on pc%0d for the traffic", pc));
      end
    end
    wait_cycles(6 * interval + 100);
    reg_read(REG_SCRUB_COUNT, scrubs_later);
    if (scrubs_later - scrubs_exit < 3) begin
      test_fail($sformatf(
                "sr_scrub: %0d scrub entries in %0d cycles after the exit",
                scrubs_later - scrubs_exit,
                6 * interval + 100
                ));
    end
  end
  reg_write(REG_SCRUB_CTRL, 32'h0);
  read_back_pages();
endtask

task automatic cbc_counts(int unsigned pc, output logic [31:0] counts[4]);
  reg_read(REG_CBC_HIT + 12'(16 * pc), counts[0]);
  reg_read(REG_CBC_MISS + 12'(16 * pc), counts[1]);
  reg_read(REG_CBC_FILL + 12'(16 * pc), counts[2]);
  reg_read(REG_CBC_WB + 12'(16 * pc), counts[3]);
endtask

// Lines written right before a flush have check bytes still in the caches. After BUSY
// falls they are on the device, so a reset loses nothing and every line reads back OKAY.
task automatic test_ecc_flush();
  ecc_line_t lines[$];
  logic [LINE_W-1:0] data[$];
  logic [31:0] first[2][4];
  logic [31:0] later[2][4];
  logic [31:0] value;
  int unsigned stale;
  int unsigned polls;
  int unsigned groups[2];
  int unsigned reads[2];
  ecc_start();
  for (int pc = 0; pc < 2; pc++) cbc_counts(pc, first[pc]);

  // whole lines, a third of them beside the line before in its check group
  groups = '{0, 0};
  reads  = '{0, 0};
  for (int n = 0; n < 48; n++) begin
    ecc_line_t line;
    logic [LINE_W-1:0] value_line;
    if (n % 3 == 2) begin
      line = group_mate(lines[n-1]);
    end else begin
      line = fresh_line(n % 2);
      groups[line.pc]++;
    end
    reads[line.pc]++;
    value_line = random_data();
    ecc_write(line, value_line, '1);
    lines.push_back(line);
    data.push_back(value_line);
  end
  wait_idle();
  reg_write(REG_CBC_CTRL, CBC_FLUSH);
  reg_read(REG_CBC_CTRL, value);
  if ((value & CBC_BUSY) == 0) test_fail("CBC_CTRL.BUSY reads 0 right after FLUSH");

  // a later line of the same group may have rewritten a check burst, so only the newest
  // data of each line is kept
  stale = 0;
  foreach (lines[i]) begin
    if (peek_device_checks(
            lines[i].pc, lines[i].bank, lines[i].row, lines[i].slot
        ) !== line_check_bytes(
            data[i]
        ))
      stale++;
  end
  $display("ecc flush: %0d of %0d lines had check bytes only in the caches at FLUSH", stale,
           lines.size());
  if (stale == 0) test_fail("no line had check bytes left in a cache, so the flush proves nothing");

  polls = 0;
  do begin
    reg_read(REG_CBC_CTRL, value);
    polls++;
  end while ((value & CBC_BUSY) != 0 && polls < 2000);
  if ((value & CBC_BUSY) != 0) test_fail("CBC_CTRL.BUSY still 1 after 2000 polls");
  foreach (lines[i]) expect_device_line(lines[i], data[i], "flushed line");

  for (int pc = 0; pc < 2; pc++) begin
    cbc_counts(pc, later[pc]);
    if (later[pc][1] - first[pc][1] < groups[pc])
      test_fail($sformatf(
                "pc%0d: CBC_MISS grew by %0d for %0d fresh groups",
                pc,
                later[pc][1] - first[pc][1],
                groups[pc]
                ));
    if (later[pc][3] == first[pc][3]) test_fail($sformatf("pc%0d: CBC_WB did not grow", pc));
    if (later[pc][2] != first[pc][2])
      test_fail($sformatf("pc%0d: CBC_FILL grew without a read", pc));
  end

  apply_reset($urandom_range(20, 2));
  wait_init();
  for (int pc = 0; pc < 2; pc++) begin
    cbc_counts(pc, later[pc]);
    if (later[pc][0] != 0 || later[pc][1] != 0 || later[pc][2] != 0 || later[pc][3] != 0)
      test_fail($sformatf("pc%0d: cache counters not zero after reset", pc));
  end
  foreach (lines[i]) ecc_read_expect(lines[i], data[i], 1'b0, "flushed line after reset");
  wait_idle();

  // every read is one pick, a hit or a miss, and each group is filled; then CLEAR
  for (int pc = 0; pc < 2; pc++) begin
    cbc_counts(pc, later[pc]);
    if (later[pc][2] < groups[pc] || later[pc][0] + later[pc][1] != reads[pc])
      test_fail($sformatf(
                "pc%0d: %0d hits, %0d misses and %0d fills for %0d line reads of %0d groups",
                pc,
                later[pc][0],
                later[pc][1],
                later[pc][2],
                reads[pc],
                groups[pc]
                ));
  end
  reg_write(REG_CBC_CTRL, CBC_CLEAR);
  for (int pc = 0; pc < 2; pc++) begin
    cbc_counts(pc, later[pc]);
    if (later[pc][0] != 0 || later[pc][1] != 0 || later[pc][2] != 0 || later[pc][3] != 0)
      test_fail($sformatf("pc%0d: cache counters not zero after CLEAR", pc));
  end
endtask

// fills pending on each cache entry, counted at the cache's ports
int unsigned fill_pending[NUM_PC][CBC_ENTRIES];
int unsigned fill_pending_max[NUM_PC];
int unsigned fill_picks[NUM_PC];

function automatic void fill_probe(int unsigned pc, col_issue_t pick, logic fill_valid,
                                   logic [CBC_IDX_W-1:0] fill_idx);
  int unsigned count[CBC_ENTRIES];
  count = fill_pending[pc];
  if (pick.op inside {COL_RD, COL_RDA} && pick.first && pick.check) begin
    count[pick.cidx]++;
    fill_picks[pc]++;
  end
  if (fill_valid) begin
    if (count[fill_idx] == 0)
      test_fail($sformatf("pc%0d: fill returned to entry %0d with none pending", pc, fill_idx));
    else count[fill_idx]--;
  end
  for (int k = 0; k < CBC_ENTRIES; k++) begin
    if (count[k] > fill_pending_max[pc]) fill_pending_max[pc] = count[k];
    if (trace && count[k] != fill_pending[pc][k])
      $display("%0d pc%0d entry %0d fills pending %0d", cycle, pc, k, count[k]);
  end
  fill_pending[pc] = count;
endfunction

`ifndef GATE_NETLIST
always @(posedge clk) begin
  if (!rst_n) begin
    fill_pending = '{default: '{default: 0}};
  end else if (cache_probes) begin
    fill_probe(0, u_dut.g_pc[0].u_pc.u_cbc.pick_i, u_dut.g_pc[0].u_pc.u_cbc.fill_valid_i,
               u_dut.g_pc[0].u_pc.u_cbc.fill_idx_i);
    fill_probe(1, u_dut.g_pc[1].u_pc.u_cbc.pick_i, u_dut.g_pc[1].u_pc.u_cbc.fill_valid_i,
               u_dut.g_pc[1].u_pc.u_cbc.fill_idx_i);
    write_back_probe(
        0, u_dut.g_pc[0].u_pc.u_cbc.pick_i,
        u_dut.g_pc[0].u_pc.u_cbc.queued_q | u_dut.g_pc[0].u_pc.u_cbc.in_flight_q,
        u_dut.g_pc[0].u_pc.u_cbc.fill_pend_q[u_dut.g_pc[0].u_pc.u_cbc.pick_i.cidx] != '0);
    write_back_probe(
        1, u_dut.g_pc[1].u_pc.u_cbc.pick_i,
        u_dut.g_pc[1].u_pc.u_cbc.queued_q | u_dut.g_pc[1].u_pc.u_cbc.in_flight_q,
        u_dut.g_pc[1].u_pc.u_cbc.fill_pend_q[u_dut.g_pc[1].u_pc.u_cbc.pick_i.cidx] != '0);
  end
end
`endif

// whole words of a line, at least one word left out so that no read is forwarded from it
function automatic logic [LINE_BYTES-1:0] some_words();
  logic [7:0] words;
  words = 8'($urandom_range(254, 1));
  return word_strobes(words);
endfunction

// One check group, cached whole and clean, takes whole-word writes to its four lines and then
// reads of them. The first line's read meets a transient double flip, and its retry fills the
// byte that its write left out while the bytes of the second and third lines are still dirty.
// Their reads, also flipped, are picked before that fill and return after the write-back,
// which a second write to the fourth line holds back until its read has returned, so their
// retries need bytes that the pending fill skips. Reads of other groups of the row space the
// picks and keep the read direction meanwhile.
task automatic fill_chain_round(int unsigned pc, int unsigned ahead, int unsigned hold,
                                int unsigned behind, int unsigned error_read);
  ecc_line_t group[4];
  ecc_line_t others[$];
  logic [LINE_W-1:0] data[4];
  logic [LINE_W-1:0] other_data[$];
  logic [LINE_W-1:0] new_data;
  logic [LINE_BYTES-1:0] strb;
  ecc_line_t base;
  int unsigned first_group;
  base = fresh_line(pc, 0);
  first_group = $urandom_range(DATA_SLOTS / 4 - 1);
  for (int s = 0; s < 4; s++) begin
    group[s] = base;
    group[s].slot = 4 * first_group + s;
    ecc_preload(group[s], data[s]);
  end
  for (int n = 0; n < int'(ahead + behind); n++) begin
    ecc_line_t line;
    logic [LINE_W-1:0] line_data;
    line = base;
    line.slot = (4 * (first_group + 1 + n / 4) + n % 4) % DATA_SLOTS;
    ecc_preload(line, line_data);
    others.push_back(line);
    other_data.push_back(line_data);
  end

  // every group cached and clean
  ecc_read_expect(group[0], data[0], 1'b0, "fill chain prefill");
  for (int n = 0; n < others.size(); n += 4)
    ecc_read_expect(others[n], other_data[n], 1'b0, "fill chain prefill");
  ecc_drain();

  // writes in one drain, the group's last, so that every read waits for its write
  foreach (others[n]) begin
    new_data = random_data();
    strb = some_words();
    ecc_write(others[n], new_data, strb);
    other_data[n] = merge_line(other_data[n], new_data, strb);
  end
  for (int s = 0; s < 4; s++) begin
    if (s < 3) flip_data(pc, base.bank, base.row, group[s].slot, $urandom_range(7), 5, 40, 1'b0);
    new_data = random_data();
    strb = some_words();
    ecc_write(group[s], new_data, strb);
    data[s] = merge_line(data[s], new_data, strb);
  end
  while (u_axi.pending() != 0) @(posedge clk);
  if (error_read != 0) dev_inject_on(pc, "RD", error_read, 1'b0, "report");

  // reads in the order they are to be picked, then the write that holds the write-back
  read_line(ecc_id(), addr_of(group[0]));
  for (int n = 0; n < int'(ahead); n++) begin
    if (n == int'(hold)) read_line(ecc_id(), addr_of(group[3]));
    read_line(ecc_id(), addr_of(others[n]));
  end
  if (hold >= ahead) read_line(ecc_id(), addr_of(group[3]));
  for (int s = 1; s < 3; s++) read_line(ecc_id(), addr_of(group[s]));
  for (int n = ahead; n < others.size(); n++) read_line(ecc_id(), addr_of(others[n]));
  while (u_axi.pending() != 0) @(posedge clk);
  new_data = random_data();
  strb = some_words();
  ecc_write(group[3], new_data, strb);
  data[3] = merge_line(data[3], new_data, strb);
  wait_idle();
  for (int s = 0; s < 4; s++) ecc_read_expect(group[s], data[s], 1'b0, "fill chain read back");
  foreach (others[n]) ecc_read_expect(others[n], other_data[n], 1'b0, "fill chain read back");
endtask

// Two fills pending on one entry: a line written whole by two writes, its read with a transient
// double flip, then a read of a line never written, whose fill draws a parity report, so that
// the write-back and the retry's fill are chosen before the report and the first fill stays
// pending until the replay. Reads of another cached group go first, so that the written
// line's check bytes are in the cache when its read is chosen. The line's first write is
// written back before the others are sent, because a second write to a line is ready only
// after the queue shows the first, and the reads would otherwise pass it.
task automatic fill_pair_round(int unsigned pc, int unsigned spacers, int unsigned error_read);
  ecc_line_t line;
  ecc_line_t other;
  ecc_line_t spacer[$];
  logic [LINE_W-1:0] data;
  logic [LINE_W-1:0] other_data;
  logic [LINE_W-1:0] spacer_data[$];
  logic [LINE_W-1:0] new_data;
  logic [LINE_BYTES-1:0] strb;
  int unsigned first_group;
  first_group = $urandom_range(DATA_SLOTS / 4 - 1);
  line = fresh_line(pc, 4 * first_group + 1);
  other = line;
  other.slot = line.slot - 1;
  ecc_preload(line, data);
  ecc_preload(other, other_data);
  for (int n = 0; n < int'(spacers); n++) begin
    ecc_line_t spare;
    logic [LINE_W-1:0] spare_data;
    spare = line;
    spare.slot = (4 * (first_group + 1) + n) % DATA_SLOTS;
    ecc_preload(spare, spare_data);
    spacer.push_back(spare);
    spacer_data.push_back(spare_data);
  end
  if (spacers != 0) ecc_read_expect(spacer[0], spacer_data[0], 1'b0, "fill pair prefill");
  new_data = random_data();
  strb = word_strobes(8'h80);
  ecc_write(line, new_data, strb);
  data = merge_line(data, new_data, strb);
  ecc_drain();
  flip_data(pc, line.bank, line.row, line.slot, $urandom_range(7), 5, 40, 1'b0);
  new_data = random_data();
  strb = word_strobes(8'h01);
  ecc_write(other, new_data, strb);
  other_data = merge_line(other_data, new_data, strb);
  new_data = random_data();
  strb = word_strobes(8'h7f);
  ecc_write(line, new_data, strb);
  data = merge_line(data, new_data, strb);
  while (u_axi.pending() != 0) @(posedge clk);
  if (error_read != 0) dev_inject_on(pc, "RD", error_read, 1'b0, "report");
  foreach (spacer[n]) read_line(ecc_id(), addr_of(spacer[n]));
  read_line(ecc_id(), addr_of(line));
  read_line(ecc_id(), addr_of(other));
  wait_idle();
  ecc_read_expect(line, data, 1'b0, "fill pair read back");
  ecc_read_expect(other, other_data, 1'b0, "fill pair read back");
  foreach (spacer[n]) ecc_read_expect(spacer[n], spacer_data[n], 1'b0, "fill pair read back");
endtask

// The chain rounds space the picks at a long read latency, and the replay rounds report a
// parity error on one of the first reads at a short one, so that reads and the fill are
// replayed. The pair rounds then place the report on a fill at a read latency of 2, and must
// leave two fills pending on one entry. The most fills pending on one cache entry is measured
// at the cache's ports.
task automatic test_ecc_fill_chain();
  int unsigned rounds;
  int unsigned ahead;
  int unsigned hold;
  int unsigned behind;
  int unsigned spacers;
  int unsigned applied;
  int unsigned most;
  parity_counts_t baseline;
  cache_probes = 1'b1;
  force phy_init_done = 1'b0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  if (!$value$plusargs("AHEAD=%d", ahead)) ahead = 6;
  if (!$value$plusargs("HOLD=%d", hold)) hold = 1;
  if (!$value$plusargs("BEHIND=%d", behind)) behind = 1;
  if (!$value$plusargs("SPACERS=%d", spacers)) spacers = 3;
  replay_setup(PAR_LAT_MAX);

  // a drain starts at four writes and runs to none, and a direction may turn after every pick
  reg_write(REG_SCHED_WM, 32'h0001_0004);
  latency_timing(24, 22, TIMING_DEFAULT.twtr);
  ecc_start();
  applied = transient_flips_applied();
  for (int round = 0; round < int'(rounds); round++) begin
    fill_chain_round(round % NUM_PC, ahead + round / 2 % 4, hold, behind, 0);
  end
  $display("ecc_fill_chain: chain rounds, most fills pending on one entry %0d and %0d",
           fill_pending_max[0], fill_pending_max[1]);

  latency_timing(4, 3, TIMING_DEFAULT.twtr);
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned pc;
    pc = round % NUM_PC;
    read_parity_counts(baseline);
    fill_chain_round(pc, 2 + round % 3, round % 2, 1, 1 + round % 6);
    wait_cycles(200);
    check_parity_counts($sformatf("ecc_fill_chain replay round %0d", round), baseline, pc, 1, 1, 1);
  end
  most = fill_pending_max[0] > fill_pending_max[1] ? fill_pending_max[0] : fill_pending_max[1];
  $display("ecc_fill_chain: replay rounds, most fills pending on one entry %0d", most);

  // The second fill is chosen after a write-back that follows the first, so it comes at least
  // RL + 5 + tWTR cycles after it and only a parity error keeps the first one pending. With
  // the report at most PAR_LAT cycles after the first fill, RL 2 and tWTR 1 leave room for it.
  // Two writes make the drain, so that the reads wait for both.
  reg_write(REG_SCHED_WM, 32'h0001_0002);
  latency_timing(2, 1, 1);
  fill_pending_max = '{default: 0};
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned pc;
    pc = round % NUM_PC;
    read_parity_counts(baseline);
    fill_pair_round(pc, spacers, 2 * spacers + 3);
    wait_cycles(200);
    check_parity_counts($sformatf("ecc_fill_chain pair round %0d", round), baseline, pc, 1, 1, 1);
  end
  if (fill_pending_max[0] < 2 || fill_pending_max[1] < 2) begin
    test_fail($sformatf(
              "ecc_fill_chain: pair rounds left at most %0d and %0d fills pending on one entry",
              fill_pending_max[0],
              fill_pending_max[1]
              ));
  end
  if (fill_pending_max[0] > most) most = fill_pending_max[0];
  if (fill_pending_max[1] > most) most = fill_pending_max[1];
  reg_write(REG_IRQ_STATUS, 32'hffff_ffff);

  wait_cycles(LOG_SETTLE);
  expect_counts(0, 0, "fill chain reads, each clean on its retry");
  if (transient_flips_pending() != 0 || transient_flips_applied() != applied + 7 * rounds) begin
    test_fail($sformatf(
              "ecc_fill_chain: %0d of %0d transient flips met a read",
              transient_flips_applied() - applied,
              7 * rounds
              ));
  end
  $display("ecc_fill_chain: %0d and %0d fills, most pending on one entry %0d", fill_picks[0],
           fill_picks[1], most);
  figure("cbc_fills_pending_max", real'(most), "fills", "7 for FillCountFull");
endtask

task automatic run_ecc_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "ecc_code": fork begin test_random_start(); test_ecc_code(); end join
    "ecc_strobes": fork begin test_random_start(); test_ecc_strobes(); end join
    "ecc_empty_lines": fork begin test_random_start(); test_ecc_empty_lines(); end join
    "sr_scrub": fork begin test_random_start(); test_sr_scrub(); end join
    "ecc_correctable": fork begin test_random_start(); test_ecc_correctable(); end join
    "ecc_uncorrectable": fork begin test_random_start(); test_ecc_uncorrectable(); end join
    "ecc_retry": fork begin test_random_start(); test_ecc_retry(); end join
    "ecc_dr3": fork begin test_random_start(); test_ecc_dr3(); end join
    "ecc_dr4": fork begin test_random_start(); test_ecc_dr4(); end join
    "ecc_dr5": fork begin test_random_start(); test_ecc_dr5(); end join
    "ecc_dr7": fork begin test_random_start(); test_ecc_dr7(); end join
    "ecc_mc1": fork begin test_random_start(); test_ecc_mc1(); end join
    "ecc_mc2": fork begin test_random_start(); test_ecc_mc2(); end join
    "ecc_scrub": fork begin test_random_start(); test_ecc_scrub(); end join
    "ecc_bucket": fork begin test_random_start(); test_ecc_bucket(); end join
    "ecc_records": fork begin test_random_start(); test_ecc_records(); end join
    "ecc_cache_full": fork begin test_random_start(); test_ecc_cache_full(); end join
    "ecc_forward": fork begin test_random_start(); test_ecc_forward(); end join
    "ecc_writeback": fork begin test_random_start(); test_ecc_writeback(); end join
    "ecc_random": fork begin test_random_start(); test_ecc_random(); end join
    "ecc_flush": fork begin test_random_start(); test_ecc_flush(); end join
    "ecc_fill_chain": fork begin test_random_start(); test_ecc_fill_chain(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
