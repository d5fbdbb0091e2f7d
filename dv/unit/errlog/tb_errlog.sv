module tb_errlog;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BUCKETS = 16;
  localparam int unsigned BUCKET_MAX = 255;
  localparam int unsigned COUNT_MAX = 65535;

  // an event must be logged within this many cycles of its arrival
  localparam int unsigned LOG_LATENCY_MAX = 8;

  // events keep this far from a nominal leak cycle, so their order against the leak is known
  localparam int unsigned LEAK_GUARD = 12;

  logic clk;
  logic rst_n;
  longint cycle;
  longint reset_cycle;
  int errors = 0;
  int checks = 0;
  string test_name;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // error log
  cfg_errlog_t log_cfg;
  logic log_clear;
  logic [NUM_PC-1:0] event_valid;
  ecc_event_t [NUM_PC-1:0] events;
  err_status_t status;
  logic ce_event;
  logic ue_event;
  logic bucket_event;

  bhm_errlog u_errlog (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (log_cfg),
      .clear_i       (log_clear),
      .event_valid_i (event_valid),
      .event_i       (events),
      .status_o      (status),
      .ce_event_o    (ce_event),
      .ue_event_o    (ue_event),
      .bucket_event_o(bucket_event)
  );

  // patrol scrub
  cfg_scrub_t scrub_cfg;
  logic run;
  logic alloc_req;
  logic alloc_gnt;
  logic [WDB_IDX_W-1:0] alloc_idx;
  logic [NUM_PC-1:0] ins_valid;
  int_req_t ins_req;
  logic [NUM_PC-1:0] ins_ready;
  logic [NUM_PC-1:0] fixed;
  logic [31:0] scrub_count;
  logic [31:0] scrub_fixed;

  bhm_scrub #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_scrub (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (scrub_cfg),
      .run_i      (run),
      .alloc_req_o(alloc_req),
      .alloc_gnt_i(alloc_gnt),
      .alloc_idx_i(alloc_idx),
      .ins_valid_o(ins_valid),
      .ins_req_o  (ins_req),
      .ins_ready_i(ins_ready),
      .fixed_i    (fixed),
      .count_o    (scrub_count),
      .fixed_o    (scrub_fixed)
  );

  // error log reference model

  typedef struct {
    logic pc;
    ecc_event_t info;
    longint arrival;
  } pending_t;

  typedef struct packed {
    logic pc;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0] row;
  } row_key_t;

  pending_t pending[$];
  err_status_t exp_status;
  row_key_t model_key[BUCKETS];
  int model_count[BUCKETS];
  int leaks_done;
  int bucket_pulses;
  int ce_pulses;
  int ue_pulses;
  bit log_monitor_on;

  function automatic err_record_t make_record(pending_t ev, bit ue);
    err_record_t record;
    record.valid = 1'b1;
    record.pc = ev.pc;
    record.bank = ev.info.bank;
    record.row = ev.info.row;
    record.slot = ev.info.slot;
    record.word = ue ? ev.info.ue_word : ev.info.ce_word;
    record.synd = ue ? ev.info.ue_synd : ev.info.ce_synd;
    return record;
  endfunction

  function automatic void model_clear();
    exp_status = '0;
    for (int i = 0; i < BUCKETS; i++) begin
      model_key[i]   = '0;
      model_count[i] = 0;
    end
  endfunction

  // leak k of the current configuration is due at reset_cycle + k * interval
  function automatic void model_leak_until(longint when);
    if (log_cfg.leak == 0) return;
    while (reset_cycle + longint'(leaks_done + 1) * longint'(log_cfg.leak) < when) begin
      leaks_done++;
      for (int i = 0; i < BUCKETS; i++) if (model_count[i] > 0) model_count[i]--;
    end
  endfunction

  // one event: counts, records, then the bucket of its row; returns whether it reaches
  function automatic bit model_apply(pending_t ev);
    row_key_t key;
    int chosen;
    int earlier;
    bit reach;

    reach = 1'b0;
    if (ev.info.ce) begin
      if (exp_status.ce_count != COUNT_MAX) exp_status.ce_count++;
      if (!exp_status.ce_first.valid) exp_status.ce_first = make_record(ev, 1'b0);
      exp_status.ce_last = make_record(ev, 1'b0);

      // a row is in the table while its count is above zero
      key = '{pc: ev.pc, bank: ev.info.bank, row: ev.info.row};
      chosen = -1;
      for (int i = 0; i < BUCKETS; i++) begin
        if (model_count[i] > 0 && model_key[i] == key) chosen = i;
      end
      // a new row starts from zero in a free or replaced entry
      if (chosen < 0) begin
        chosen = 0;
        for (int i = 1; i < BUCKETS; i++) begin
          if (model_count[i] < model_count[chosen]) chosen = i;
        end
        model_count[chosen] = 0;
      end
      model_key[chosen] = key;
      earlier = model_count[chosen];
      if (earlier < BUCKET_MAX) model_count[chosen] = earlier + 1;
      if (log_cfg.threshold != 0 && model_count[chosen] == int'(log_cfg.threshold) &&
          earlier == int'(log_cfg.threshold) - 1) begin
        reach = 1'b1;
        exp_status.bucket_row = '{
            valid: 1'b1,
            pc: ev.pc,
            bank: ev.info.bank,
            row: ev.info.row,
            slot: '0,
            word: '0,
            synd: '0
        };
      end
    end
    if (ev.info.ue) begin
      if (exp_status.ue_count != COUNT_MAX) exp_status.ue_count++;
      if (!exp_status.ue_first.valid) exp_status.ue_first = make_record(ev, 1'b1);
      exp_status.ue_last = make_record(ev, 1'b1);
    end
    return reach;
  endfunction

  // a clear drops every event not yet counted
  logic clear_taken;
  always @(posedge clk) clear_taken <= rst_n && log_clear;

  // the log's pulses mark the cycle after it takes an event, in arrival order
  always @(negedge clk) begin
    if (rst_n && log_monitor_on) begin
      if (clear_taken) begin
        model_clear();
        pending.delete();
      end
      if (ce_event || ue_event) begin
        pending_t ev;
        bit reach;
        check(pending.size() > 0, "log pulse without a pending event");
        if (pending.size() > 0) begin
          ev = pending.pop_front();
          check(cycle - ev.arrival <= LOG_LATENCY_MAX, $sformatf(
                "event of cycle %0d logged in cycle %0d", ev.arrival, cycle));
          check(ce_event === ev.info.ce && ue_event === ev.info.ue, $sformatf(
                "pulses ce %b ue %b for an event with ce %b ue %b (pc %0d, cycle %0d)",
                ce_event,
                ue_event,
                ev.info.ce,
                ev.info.ue,
                ev.pc,
                ev.arrival
                ));
          model_leak_until(ev.arrival);
          reach = model_apply(ev);
          check(bucket_event === reach, $sformatf(
                "bucket pulse %b, expected %b, for pc %0d bank %0d row 0x%0h at cycle %0d",
                bucket_event,
                reach,
                ev.pc,
                ev.info.bank,
                ev.info.row,
                cycle
                ));
        end
      end else begin
        check(bucket_event === 1'b0, "bucket pulse without a log pulse");
      end
      bucket_pulses += int'(bucket_event === 1'b1);
      ce_pulses += int'(ce_event === 1'b1);
      ue_pulses += int'(ue_event === 1'b1);
      check(status === exp_status, $sformatf(
            "status 0x%h, expected 0x%h at cycle %0d", status, exp_status, cycle));
      foreach (pending[i]) begin
        check(cycle - pending[i].arrival <= LOG_LATENCY_MAX, $sformatf(
              "event of cycle %0d still not logged in cycle %0d", pending[i].arrival, cycle));
      end
    end
  end

  // error log stimulus

  row_key_t row_pool[$];

  function automatic void make_row_pool(int size);
    row_key_t key;
    row_pool.delete();
    for (int i = 0; i < size; i++) begin
      key.pc   = 1'($urandom());
      key.bank = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
      key.row  = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
      row_pool.push_back(key);
    end
  endfunction

  function automatic ecc_event_t random_event(logic [MAX_BANK_W-1:0] bank,
                                              logic [MAX_ROW_W-1:0] row, int kind);
    ecc_event_t info;
    info = '0;
    info.ce = (kind == 0) || (kind == 2);
    info.ue = (kind == 1) || (kind == 2);
    info.ce_word = 3'($urandom());
    info.ce_synd = 8'($urandom());
    info.ue_word = 3'($urandom());
    info.ue_synd = 8'($urandom());
    info.bank = bank;
    info.row = row;
    info.slot = SLOT_W'($urandom_range(DATA_SLOTS - 1));
    return info;
  endfunction

  // cycles of the next posedge that keep clear of a nominal leak
  function automatic bit leak_clear(longint when);
    longint phase;
    if (log_cfg.leak == 0) return 1'b1;
    phase = (when - reset_cycle) % longint'(log_cfg.leak);
    return phase > LEAK_GUARD && phase < longint'(log_cfg.leak) - LEAK_GUARD;
  endfunction

  // drive one cycle of events; pcs holds the channels that deliver, PC0 first in the model
  task automatic send(logic [NUM_PC-1:0] pcs, ecc_event_t info0, ecc_event_t info1);
    pending_t ev;
    @(negedge clk);
    event_valid = pcs;
    events[0]   = info0;
    events[1]   = info1;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (pcs[pc]) begin
        ev.pc = 1'(pc);
        ev.info = events[pc];
        ev.arrival = cycle;
        pending.push_back(ev);
      end
    end
    @(negedge clk);
    event_valid = '0;
  endtask

  task automatic send_one(int pc, row_key_t key, int kind);
    ecc_event_t info;
    info = random_event(key.bank, key.row, kind);
    if (pc == 0) send(2'b01, info, '0);
    else send(2'b10, '0, info);
  endtask

  task automatic wait_logged();
    int guard;
    guard = 0;
    while (pending.size() > 0 && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    check(pending.size() == 0, "events never logged");
    repeat (2) @(negedge clk);
  endtask

  task automatic clear_log();
    wait_logged();
    @(negedge clk);
    log_clear = 1'b1;
    @(negedge clk);
    log_clear = 1'b0;
    #1;
    check(status === '0, $sformatf("status 0x%h after a clear", status));
  endtask

  task automatic reset_all(cfg_errlog_t cfg);
    log_monitor_on = 1'b0;
    @(negedge clk);
    rst_n   = 1'b0;
    log_cfg = cfg;
    pending.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    leaks_done = 0;
    model_clear();
    log_monitor_on = 1'b1;
  endtask

  // first and last records, both classes, both channels in one cycle
  task automatic test_records();
    row_key_t   key;
    ecc_event_t info0;
    ecc_event_t info1;

    reset_all('{threshold: 8'd0, leak: 32'd0});
    key = '{pc: 1'b0, bank: 5'd1, row: 16'h0012};
    send_one(0, key, 0);
    wait_logged();
    check(status.ce_count == 16'd1 && status.ue_count == 16'd0, "counts after one CE");
    check(status.ce_first.valid && status.ce_first == status.ce_last, "first equals last");
    send_one(1, key, 1);
    send_one(0, key, 2);
    wait_logged();
    check(status.ce_count == 16'd2 && status.ue_count == 16'd2, "counts after CE, UE, both");
    check(status.ue_first.pc == 1'b1 && status.ue_last.pc == 1'b0, "UE first from PC1");

    // same cycle, PC0 is taken first
    clear_log();
    info0 = random_event(5'd2, 16'h0100, 2);
    info1 = random_event(5'd3, 16'h0200, 2);
    send(2'b11, info0, info1);
    wait_logged();
    check(status.ce_first.pc == 1'b0 && status.ce_last.pc == 1'b1, "PC0 earlier PC1, CE");
    check(status.ue_first.pc == 1'b0 && status.ue_last.pc == 1'b1, "PC0 earlier PC1, UE");
    check(status.ce_first.row == 16'h0100 && status.ce_last.row == 16'h0200, "rows of records");

    // back to back on alternating channels and in pairs
    for (int n = 0; n < 200; n++) begin
      info0 = random_event(MAX_BANK_W'($urandom_range(NUM_BANKS - 1)), 16'($urandom()),
                           $urandom_range(2));
      info1 = random_event(MAX_BANK_W'($urandom_range(NUM_BANKS - 1)), 16'($urandom()),
                           $urandom_range(2));
      send(2'($urandom_range(3, 1)), info0, info1);
    end
    wait_logged();
    clear_log();
    send_one(1, key, 0);
    wait_logged();
    check(status.ce_first.pc == 1'b1 && status.ce_count == 16'd1, "first record after a clear");

    // an event in the cycle of a clear or just before it is never counted after the clear
    for (int lead = 0; lead < 4; lead++) begin
      @(negedge clk);
      event_valid = 2'b11;
      events[0]   = random_event(5'd4, 16'h0300, 2);
      events[1]   = random_event(5'd5, 16'h0301, 2);
      pending.push_back('{pc: 1'b0, info: events[0], arrival: cycle});
      pending.push_back('{pc: 1'b1, info: events[1], arrival: cycle});
      log_clear = (lead == 0);
      @(negedge clk);
      event_valid = '0;
      log_clear   = 1'b0;
      if (lead > 0) begin
        repeat (lead - 1) @(negedge clk);
        log_clear = 1'b1;
        @(negedge clk);
        log_clear = 1'b0;
      end
      repeat (4) @(negedge clk);
      check(status === '0, $sformatf("event from before a clear logged after it, lead %0d", lead));
      clear_log();
    end
  endtask

  // counts saturate at 65535
  task automatic test_saturation();
    ecc_event_t info;
    reset_all('{threshold: 8'd0, leak: 32'd0});
    for (int n = 0; n < COUNT_MAX + 40; n++) begin
      info = random_event(5'd0, 16'($urandom_range(7)), 2);
      @(negedge clk);
      event_valid = 2'b11;
      events[0]   = info;
      events[1]   = info;
      pending.push_back('{pc: 1'b0, info: info, arrival: cycle});
      pending.push_back('{pc: 1'b1, info: info, arrival: cycle});
      @(negedge clk);
      event_valid = '0;
      if (n % 1000 == 0) wait_logged();
    end
    wait_logged();
    check(status.ce_count == 16'hFFFF && status.ue_count == 16'hFFFF, $sformatf(
          "counts 0x%h 0x%h after saturation", status.ce_count, status.ue_count));
  endtask

  // threshold crossing, zero threshold, saturation of a bucket, allocation and replacement
  task automatic test_buckets();
    row_key_t keys[BUCKETS+1];
    int pulses_before;
    int pulses_start;

    reset_all('{threshold: 8'd3, leak: 32'd0});
    pulses_start = bucket_pulses;
    for (int i = 0; i <= BUCKETS; i++) begin
      keys[i] = '{pc: 1'(i), bank: MAX_BANK_W'(i % NUM_BANKS), row: MAX_ROW_W'(16 + i)};
    end

    // third event of a row raises the pulse once
    for (int n = 0; n < 5; n++) send_one(keys[0].pc, keys[0], 0);
    wait_logged();
    check(bucket_pulses == pulses_start + 1, $sformatf(
          "%0d bucket pulses for one row", bucket_pulses - pulses_start));
    check(
        status.bucket_row.valid && status.bucket_row.row == keys[0].row &&
              status.bucket_row.pc == keys[0].pc && status.bucket_row.slot == '0,
        "bucket row record");

    // an uncorrectable event does not count
    clear_log();
    pulses_before = bucket_pulses;
    for (int n = 0; n < 5; n++) send_one(0, keys[1], 1);
    wait_logged();
    check(bucket_pulses == pulses_before, "bucket pulse from uncorrectable events");

    // sixteen rows fill the table, row 0 at one, the rest at two; a new row replaces row 0
    // and starts from zero, so its third event reaches three
    clear_log();
    pulses_before = bucket_pulses;
    for (int i = 0; i < BUCKETS; i++) send_one(keys[i].pc, keys[i], 0);
    for (int i = 1; i < BUCKETS; i++) send_one(keys[i].pc, keys[i], 0);
    wait_logged();
    check(bucket_pulses == pulses_before, "pulse while filling the table");
    send_one(keys[BUCKETS].pc, keys[BUCKETS], 0);
    wait_logged();
    check(bucket_pulses == pulses_before, "pulse on the replacing event");
    send_one(keys[BUCKETS].pc, keys[BUCKETS], 0);
    wait_logged();
    check(bucket_pulses == pulses_before, "pulse on the second event of the replacing row");
    send_one(keys[BUCKETS].pc, keys[BUCKETS], 0);
    wait_logged();
    check(bucket_pulses == pulses_before + 1 && status.bucket_row.row == keys[BUCKETS].row,
          "replacing row reaches the threshold from zero");

    // row 0 is gone; back in, it replaces the lowest of the rest, all at two, so index 1,
    // and its count starts again from zero
    send_one(keys[0].pc, keys[0], 0);
    wait_logged();
    check(bucket_pulses == pulses_before + 1, "returning row keeps no count of the replaced row");

    // threshold zero never raises the pulse
    reset_all('{threshold: 8'd0, leak: 32'd0});
    for (int n = 0; n < 300; n++) send_one(0, keys[2], 0);
    wait_logged();
    check(bucket_pulses == pulses_before + 1, "pulse with threshold zero");
    check(!status.bucket_row.valid, "bucket row with threshold zero");

    // a bucket saturates at 255 and reaches 255 once
    reset_all('{threshold: 8'd255, leak: 32'd0});
    for (int n = 0; n < 300; n++) send_one(1, keys[3], 0);
    wait_logged();
    check(bucket_pulses == pulses_before + 2, "one pulse at a threshold of 255");
  endtask

  // every leak interval each count falls by one
  task automatic test_leak();
    row_key_t key;
    int pulses_before;
    key = '{pc: 1'b1, bank: 5'd0, row: 16'h0042};
    reset_all('{threshold: 8'd4, leak: 32'd100});
    pulses_before = bucket_pulses;

    // three events, two leaks, three more: the count is 1 + 3 and reaches 4 on the last
    while (!leak_clear(cycle + 1)) @(negedge clk);
    for (int n = 0; n < 3; n++) send_one(1, key, 0);
    wait_logged();
    while (cycle < reset_cycle + 2 * 100 + LEAK_GUARD + 2) @(negedge clk);
    for (int n = 0; n < 2; n++) send_one(1, key, 0);
    wait_logged();
    check(bucket_pulses == pulses_before, "pulse earlier the count reaches 4 after leaks");
    send_one(1, key, 0);
    wait_logged();
    check(bucket_pulses == pulses_before + 1, "pulse when the leaked count reaches 4");

    // a long wait empties the bucket and the row leaves the table
    while (cycle < reset_cycle + 10 * 100 + LEAK_GUARD + 2) @(negedge clk);
    for (int n = 0; n < 3; n++) send_one(1, key, 0);
    wait_logged();
    check(bucket_pulses == pulses_before + 1, "pulse after the bucket leaked empty");
  endtask

  // random events from a small row pool under the model
  task automatic test_random(int events_total);
    ecc_event_t info0;
    ecc_event_t info1;
    logic [NUM_PC-1:0] pcs;
    int sent;
    int idle;

    for (int round = 0; round < 4; round++) begin
      reset_all('{threshold: 8'($urandom_range(6, 1)),
                leak: (round == 0) ? 32'd0 : 32'($urandom_range(300, 60))});
      make_row_pool($urandom_range(40, 12));
      sent = 0;
      while (sent < events_total) begin
        idle = $urandom_range(3);
        repeat (idle) @(negedge clk);
        if (!leak_clear(cycle + 1)) begin
          @(negedge clk);
          continue;
        end
        pcs = 2'($urandom_range(3, 1));
        info0 = random_event(
            row_pool[$urandom_range(
                row_pool.size()-1
            )].bank,
            row_pool[$urandom_range(
                row_pool.size()-1
            )].row,
            ($urandom_range(
                9
            ) < 7) ? 0 : $urandom_range(
                2)
        );
        info1 = random_event(
            row_pool[$urandom_range(
                row_pool.size()-1
            )].bank,
            row_pool[$urandom_range(
                row_pool.size()-1
            )].row,
            ($urandom_range(
                9
            ) < 7) ? 0 : $urandom_range(
                2)
        );
        send(pcs, info0, info1);
        sent += $countones(pcs);
        if ($urandom_range(500) == 0) clear_log();
      end
      wait_logged();
    end
  endtask

  // scrub reference model: walk order, slot use, interval and counts

  typedef struct packed {
    logic [0:0] pc;
    logic [SLOT_W-1:0] slot;
    logic [BANK_W-1:0] bank;
    logic [ROW_BITS-1:0] row;
  } walk_t;

  walk_t walk;
  logic [WDB_IDX_W-1:0] granted[$];
  longint granted_at[$];
  longint last_take;
  longint takes;
  longint fixed_total;
  int min_gap;
  int exact_gap;
  bit scrub_monitor_on;
  bit prev_valid_pending;
  logic [NUM_PC-1:0] prev_valid;
  int_req_t prev_req;
  logic prev_start;
  logic prev_alloc_req;
  logic prev_run;

  function automatic walk_t walk_next(walk_t w);
    walk_t n;
    n = w;
    n.pc = ~w.pc;
    if (w.pc == 1'b1) begin
      n.slot = (w.slot == SLOT_W'(DATA_SLOTS - 1)) ? '0 : w.slot + 1'b1;
      if (w.slot == SLOT_W'(DATA_SLOTS - 1)) begin
        n.bank = w.bank + 1'b1;
        if (w.bank == BANK_W'(NUM_BANKS - 1)) n.row = w.row + 1'b1;
      end
    end
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n && scrub_monitor_on) begin
      // an offer holds until taken, and nothing new starts while paused
      if (prev_valid_pending) begin
        check(ins_valid === prev_valid && ins_req === prev_req,
              "offer changed earlier it was taken");
      end
      if (alloc_req === 1'b1 && prev_alloc_req !== 1'b1) begin
        check(prev_start === 1'b1, "slot request while disabled or paused");
      end
      if (ins_valid != '0 && prev_valid == '0) begin
        check(prev_run === 1'b1, "offer raised while paused");
      end
      prev_valid_pending = (ins_valid != '0) && ((ins_valid & ins_ready) == '0);
      prev_valid = ins_valid;
      prev_req = ins_req;
      prev_start = scrub_cfg.enable && run;
      prev_alloc_req = alloc_req;
      prev_run = run;

      if (alloc_req === 1'b1 && alloc_gnt === 1'b1) begin
        granted.push_back(alloc_idx);
        granted_at.push_back(cycle);
      end
      fixed_total += $countones(fixed);
      if ((ins_valid & ins_ready) != '0) begin
        logic [WDB_IDX_W-1:0] idx;
        longint gap;
        gap = cycle - last_take;
        check($onehot(ins_valid), $sformatf("ins_valid_o %b", ins_valid));
        check(ins_valid[walk.pc] === 1'b1, $sformatf(
              "take on channel %b, expected %0d", ins_valid, walk.pc));
        check(ins_req.etype == ENTRY_SCRUB, "scrub entry type");
        check(
            ins_req.slot == walk.slot && ins_req.bank == MAX_BANK_W'(walk.bank) &&
                  ins_req.row == MAX_ROW_W'(walk.row),
            $sformatf(
            "scrub at slot %0d bank %0d row 0x%0h, expected slot %0d bank %0d row 0x%0h",
            ins_req.slot,
            ins_req.bank,
            ins_req.row,
            walk.slot,
            walk.bank,
            walk.row
            ));
        check(granted.size() > 0, "scrub entry without a granted slot");
        if (granted.size() > 0) begin
          idx = granted.pop_front();
          check(ins_req.wdb_idx == idx, $sformatf(
                "scrub slot %0d, granted %0d", ins_req.wdb_idx, idx));

          // with every grant and ready at once, a slot is asked for just in time
          if (exact_gap > 1 && takes > 0) begin
            check(cycle - granted_at[0] == 1, $sformatf(
                  "slot granted %0d cycles before its entry was taken", cycle - granted_at[0]));
          end
          void'(granted_at.pop_front());
        end
        if (takes > 0) begin
          check(gap >= min_gap, $sformatf(
                "scrub entries %0d cycles apart, interval %0d", gap, min_gap));
          if (exact_gap > 0) begin
            check(gap == exact_gap, $sformatf(
                  "scrub entries %0d cycles apart with every slot and channel ready, expected %0d",
                  gap,
                  exact_gap
                  ));
          end
        end
        last_take = cycle;
        takes++;
        walk = walk_next(walk);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && scrub_monitor_on) begin
      check(scrub_count === 32'(takes), $sformatf(
            "SCRUB_COUNT %0d, expected %0d", scrub_count, takes));
      check(scrub_fixed === 32'(fixed_total), $sformatf(
            "SCRUB_FIXED %0d, expected %0d", scrub_fixed, fixed_total));
      if (ins_valid != '0) begin
        check(granted.size() > 0, "offer without a granted slot");
        check(ins_req.etype == ENTRY_SCRUB, "offer type");
      end
      // one slot for the next entry, and one more only at an interval of 1
      check(granted.size() <= ((scrub_cfg.interval < 2) ? 2 : 1), $sformatf(
            "%0d granted slots held at interval %0d", granted.size(), scrub_cfg.interval));
      check(!$isunknown({alloc_req, ins_valid}), "scrub handshake unknown");
    end
  end

  // slot grants and channel readiness, each ready with its own chance in percent
  int grant_chance;
  int ready_chance;

  always @(negedge clk) begin
    alloc_gnt <= alloc_req && ($urandom_range(99) < grant_chance);
    alloc_idx <= WDB_IDX_W'($urandom());
    for (int pc = 0; pc < NUM_PC; pc++) ins_ready[pc] <= ($urandom_range(99) < ready_chance);
    fixed <= NUM_PC'($urandom_range(3)) & {NUM_PC{$urandom_range(3) == 0}};
  end

  task automatic reset_scrub(cfg_scrub_t cfg);
    scrub_monitor_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    scrub_cfg = cfg;
    granted.delete();
    granted_at.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    walk = '0;
    takes = 0;
    fixed_total = 0;
    last_take = 0;
    prev_valid_pending = 1'b0;
    prev_valid = '0;
    prev_alloc_req = 1'b0;
    prev_start = 1'b0;
    prev_run = 1'b0;
    scrub_monitor_on = 1'b1;
  endtask

  function automatic int gap_of(logic [31:0] interval);
    return (interval == 0) ? 1 : int'(interval);
  endfunction

  // with every grant and ready at once, entries come exactly one interval apart
  task automatic test_scrub_interval();
    logic [31:0] intervals[$] = '{0, 1, 2, 3, 4, 7, 40};
    foreach (intervals[i]) begin
      grant_chance = 100;
      ready_chance = 100;
      run = 1'b1;
      reset_scrub('{enable: 1'b1, interval: intervals[i]});
      min_gap   = gap_of(intervals[i]);
      exact_gap = min_gap;
      repeat (400) @(negedge clk);
      check(takes >= 400 / min_gap - 5, $sformatf(
            "%0d scrub entries in 400 cycles at interval %0d", takes, intervals[i]));
    end
    exact_gap = 0;
  endtask

  // a pause stops the interval count, so it delays the next entry by exactly its length
  task automatic test_scrub_pause();
    int    offsets[$] = '{1, 5, 20, 36, 37, 38, 39};
    longint prior;
    longint taken_at;
    int    pause;
    grant_chance = 100;
    ready_chance = 100;
    run = 1'b1;
    reset_scrub('{enable: 1'b1, interval: 32'd40});
    min_gap   = 40;
    exact_gap = 0;
    foreach (offsets[i]) begin
      pause = $urandom_range(200, 1);
      prior = takes;
      while (takes == prior) @(negedge clk);
      taken_at = last_take;
      while (cycle - taken_at < offsets[i]) @(negedge clk);
      run = 1'b0;
      repeat (pause) @(negedge clk);
      check(takes == prior + 1, "scrub entry taken while paused");
      run = 1'b1;
      while (takes == prior + 1 && cycle - taken_at < 1000) @(negedge clk);
      check(last_take - taken_at == 40 + pause, $sformatf(
            "paused %0d cycles from %0d cycles after a take, next entry %0d cycles later",
            pause,
            offsets[i],
            last_take - taken_at
            ));
    end
  endtask

  // slots and channels that keep the walker waiting, pauses and disables
  task automatic test_scrub_waits();
    longint earlier;
    run = 1'b1;
    reset_scrub('{enable: 1'b1, interval: 32'd5});
    min_gap   = 5;
    exact_gap = 0;
    for (int phase = 0; phase < 12; phase++) begin
      grant_chance = $urandom_range(100, 5);
      ready_chance = $urandom_range(100, 5);
      repeat (600) @(negedge clk);
    end

    // paused: the entry on offer may still be taken, nothing else
    grant_chance = 100;
    ready_chance = 0;
    repeat (20) @(negedge clk);
    run = 1'b0;
    repeat (3) @(negedge clk);
    earlier = takes;
    ready_chance = 100;
    repeat (300) @(negedge clk);
    check(takes - earlier <= 1, $sformatf("%0d scrub entries while paused", takes - earlier));
    check(alloc_req === 1'b0 && ins_valid == '0, "walker idle while paused");
    run = 1'b1;
    repeat (100) @(negedge clk);
    check(takes - earlier >= 10, "walker resumes after a pause");

    // a slot granted while paused waits for the run
    grant_chance = 0;
    while (alloc_req !== 1'b1) @(negedge clk);
    run = 1'b0;
    grant_chance = 100;
    earlier = takes;
    repeat (100) @(negedge clk);
    check(takes == earlier && ins_valid == '0 && granted.size() == 1,
          "slot granted while paused is not offered");
    run = 1'b1;
    repeat (20) @(negedge clk);
    check(takes > earlier, "slot granted while paused is offered after it");

    // a longer interval written while a slot is asked for holds the slot until it is due
    grant_chance = 0;
    while (alloc_req !== 1'b1) @(negedge clk);
    scrub_cfg.interval = 32'd50;
    min_gap = 50;
    grant_chance = 100;
    earlier = takes;
    repeat (200) @(negedge clk);
    check(takes - earlier >= 3, "entries after a longer interval");
    min_gap = 5;
    scrub_cfg.interval = 32'd5;
    repeat (60) @(negedge clk);

    // disabled: no new slot is asked for
    scrub_cfg.enable = 1'b0;
    repeat (20) @(negedge clk);
    earlier = takes;
    repeat (300) @(negedge clk);
    check(takes == earlier && alloc_req === 1'b0, "walker idle while disabled");
    scrub_cfg.enable = 1'b1;

    // an interval change holds from the next entry on
    repeat (50) @(negedge clk);
    scrub_cfg.interval = 32'd60;
    repeat (70) @(negedge clk);
    min_gap = 60;
    earlier = takes;
    repeat (600) @(negedge clk);
    check(takes - earlier >= 9 && takes - earlier <= 10, $sformatf(
          "%0d entries in 600 cycles at an interval of 60", takes - earlier));
  endtask

  // a whole walk of the device and the wrap to its start
  task automatic test_scrub_wrap();
    longint total;
    total = longint'(NUM_PC) * DATA_SLOTS * NUM_BANKS * (longint'(1) << ROW_BITS);
    grant_chance = 100;
    ready_chance = 100;
    run = 1'b1;
    reset_scrub('{enable: 1'b1, interval: 32'd1});
    min_gap   = 1;
    exact_gap = 1;
    while (takes < total + 5) @(negedge clk);
    $display("scrub walk of %0d entries checked past its wrap", total);
    exact_gap = 0;
  endtask


  initial begin
    rst_n = 1'b0;
    cycle = 0;
    log_cfg = ERRLOG_DEFAULT;
    log_clear = 1'b0;
    event_valid = '0;
    events = '0;
    log_monitor_on = 1'b0;
    scrub_monitor_on = 1'b0;
    scrub_cfg = SCRUB_DEFAULT;
    run = 1'b0;
    grant_chance = 100;
    ready_chance = 100;
    bucket_pulses = 0;
    ce_pulses = 0;
    ue_pulses = 0;
    min_gap = 1;
    exact_gap = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "errlog";

    case (test_name)
      "errlog": begin
        test_records();
        test_buckets();
        test_leak();
        test_random(3000);
        test_saturation();
      end
      "scrub": begin
        test_scrub_interval();
        test_scrub_pause();
        test_scrub_waits();
      end
      "wrap":  test_scrub_wrap();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) $display("tb_errlog %s passed, %0d checks", test_name, checks);
    else $error("tb_errlog %s failed, %0d of %0d checks", test_name, errors, checks);
    $finish;
  end

  initial begin
    repeat (20_000_000) @(posedge clk);
    $fatal(1, "tb_errlog timed out");
  end

endmodule
