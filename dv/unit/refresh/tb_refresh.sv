module tb_refresh;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;
  parameter int unsigned PHASE_CYCLES = 40000;

  localparam int unsigned QUEUE_CAP = 6;
  localparam int COMMIT_DEADLINE = 3000;
  localparam int FILTER_LATENCY = 4;

  typedef bit bool_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // stimulus-side signals
  logic                                       enable;
  cfg_refresh_t                               cfg_refresh;
  cfg_timing_t                                shadow;
  logic                                       tim_commit;
  logic                                       fallback;
  logic         [          1:0]               temp_rate;
  logic                                       dev_busy;
  logic         [NUM_BANKS-1:0]               queued_hits;
  logic         [NUM_BANKS-1:0]               queued_any;
  row_cmd_t                                   row_cmd;
  col_cmd_t                                   col_cmd;
  logic                                       req_gnt;

  // design outputs
  logic                                       tim_commit_done;
  cfg_timing_t                                active;
  logic         [          1:0]               temp_shift;
  logic         [NUM_BANKS-1:0]               bank_open;
  logic         [NUM_BANKS-1:0][ROW_BITS-1:0] open_row;
  logic         [NUM_BANKS-1:0]               act_ok;
  logic         [NUM_BANKS-1:0]               pre_ok;
  logic         [NUM_BANKS-1:0]               rd_ok;
  logic         [NUM_BANKS-1:0]               wr_ok;
  logic         [NUM_BANKS-1:0]               refpb_ok;
  logic                                       prea_ok;
  logic                                       ref_ok;
  logic                                       mrs_ok;
  logic                                       pde_ok;
  logic                                       pdx_ok;
  logic                                       sre_ok;
  logic                                       srx_ok;
  logic                                       ref_busy;
  logic         [NUM_BANKS-1:0]               refpb_busy;
  logic                                       busy_ext_valid;
  logic         [         15:0]               busy_ext_cycles;
  logic                                       busy_timeout;
  logic                                       req_valid;
  row_cmd_t                                   req_cmd;
  logic                                       req_urgent;
  logic         [NUM_BANKS-1:0]               hold;
  ref_status_t                                status;

  bhm_temp_filter u_filter (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .temp_rate_i (temp_rate),
      .stable_i    (cfg_refresh.temp_stable),
      .temp_shift_o(temp_shift)
  );

  bhm_timing #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_timing (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (active),
      .busy_limit_i     (cfg_refresh.busy_limit),
      .dev_busy_i       (dev_busy),
      .row_cmd_i        (row_cmd),
      .col_cmd_i        (col_cmd),
      .bank_open_o      (bank_open),
      .open_row_o       (open_row),
      .act_ok_o         (act_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .refpb_ok_o       (refpb_ok),
      .prea_ok_o        (prea_ok),
      .ref_ok_o         (ref_ok),
      .mrs_ok_o         (mrs_ok),
      .pde_ok_o         (pde_ok),
      .pdx_ok_o         (pdx_ok),
      .sre_ok_o         (sre_ok),
      .srx_ok_o         (srx_ok),
      .ref_busy_o       (ref_busy),
      .refpb_busy_o     (refpb_busy),
      .busy_ext_valid_o (busy_ext_valid),
      .busy_ext_cycles_o(busy_ext_cycles),
      .busy_timeout_o   (busy_timeout)
  );

  bhm_refresh #(
      .NUM_BANKS(NUM_BANKS)
  ) u_refresh (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enable_i         (enable),
      .cfg_i            (cfg_refresh),
      .cfg_timing_i     (shadow),
      .tim_commit_i     (tim_commit),
      .tim_commit_done_o(tim_commit_done),
      .cfg_timing_o     (active),
      .temp_shift_i     (temp_shift),
      .fallback_i       (fallback),
      .self_refresh_i   (1'b0),
      .bank_open_i      (bank_open),
      .pre_ok_i         (pre_ok),
      .refpb_ok_i       (refpb_ok),
      .prea_ok_i        (prea_ok),
      .ref_ok_i         (ref_ok),
      .ref_busy_i       (ref_busy),
      .refpb_busy_i     (refpb_busy),
      .queued_hits_i    (queued_hits),
      .queued_any_i     (queued_any),
      .row_cmd_i        (row_cmd),
      .req_valid_o      (req_valid),
      .req_cmd_o        (req_cmd),
      .req_urgent_o     (req_urgent),
      .req_gnt_i        (req_gnt),
      .hold_o           (hold),
      .busy_ext_valid_i (busy_ext_valid),
      .busy_ext_cycles_i(busy_ext_cycles),
      .busy_timeout_i   (busy_timeout),
      .status_o         (status)
  );

  int errors;

  task automatic fail(string message);
    errors++;
    if (errors < 30) $error("%s", message);
  endtask

  // traffic: requests per bank for its open row (hits) or for another row (misses)
  typedef enum int {
    T_IDLE,
    T_RANDOM,
    T_STREAM,
    T_ALL_HITS
  } traffic_e;

  traffic_e traffic;
  int hit_count[NUM_BANKS];
  int miss_count[NUM_BANKS];
  int stream_bank;
  int stream_left;

  function automatic int queued(int b);
    return hit_count[b] + miss_count[b];
  endfunction

  task automatic add_request(int b, bit hit);
    if (queued(b) >= QUEUE_CAP) return;
    if (bank_open[b] && hit) hit_count[b]++;
    else miss_count[b]++;
  endtask

  task automatic arrivals();
    case (traffic)
      T_RANDOM: begin
        if ($urandom_range(99) < 40)
          add_request($urandom_range(NUM_BANKS - 1), 1'($urandom_range(1)));
      end
      T_STREAM: begin
        if ($urandom_range(99) < 90) begin
          add_request(stream_bank, 1'b1);
          if (--stream_left == 0) begin
            stream_bank = (stream_bank + 1) % NUM_BANKS;
            stream_left = 64;
          end
        end
      end
      T_ALL_HITS: begin
        for (int i = 0; i < 2; i++) add_request($urandom_range(NUM_BANKS - 1), 1'b1);
      end
      default: ;
    endcase
  endtask

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      queued_hits[b] = bank_open[b] && hit_count[b] > 0;
      queued_any[b]  = queued(b) > 0;
    end
  end

  // a scheduler: urgent refresh first, then host row commands, then refresh
  bit init_active;
  bit init_prea_done;
  bit init_ref_done;

  task automatic schedule(output row_cmd_t r, output col_cmd_t c, output logic gnt);
    int candidates [$];
    bit host_first;
    r   = '0;
    c   = '0;
    gnt = 1'b0;

    if (init_active) begin
      if (!init_prea_done && prea_ok) begin
        r.op = ROW_PREA;
        init_prea_done = 1'b1;
      end else if (init_prea_done && !init_ref_done && ref_ok && bank_open == '0) begin
        r.op = ROW_REF;
        init_ref_done = 1'b1;
      end
      r.par = row_parity(r);
      return;
    end

    host_first = $urandom_range(99) < 60;
    if (req_valid && (req_urgent || !host_first)) begin
      r   = req_cmd;
      gnt = 1'b1;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_open[b] && miss_count[b] > 0 && hit_count[b] == 0 && pre_ok[b])
          candidates.push_back(b);
        if (!bank_open[b] && miss_count[b] > 0 && act_ok[b] && !hold[b] && !req_urgent)
          candidates.push_back(b);
      end
      if (candidates.size() != 0 && $urandom_range(99) < 80) begin
        int b;
        b = candidates[$urandom_range(candidates.size()-1)];
        r.op = bank_open[b] ? ROW_PRE : ROW_ACT;
        r.bank = MAX_BANK_W'(b);
        if (r.op == ROW_ACT) r.row = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
      end else if (req_valid) begin
        r   = req_cmd;
        gnt = 1'b1;
      end
    end

    // one read for a bank with hits that has no row command this cycle, and none to a bank
    // that an urgent refresh holds
    if (!(r.op inside {ROW_PREA, ROW_PDE, ROW_SRE}) && $urandom_range(99) < 85) begin
      candidates.delete();
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (queued_hits[b] && rd_ok[b] && !(req_urgent && hold[b]) &&
            !(r.op inside {ROW_ACT, ROW_PRE, ROW_REFPB} && int'(r.bank) == b))
          candidates.push_back(b);
      end
      if (candidates.size() != 0) begin
        c.op   = COL_RD;
        c.bank = MAX_BANK_W'(candidates[$urandom_range(candidates.size()-1)]);
        c.col  = COL_W'($urandom_range(63));
      end
    end
    r.par = row_parity(r);
    c.par = col_parity(c);
  endtask

  task automatic apply_schedule(row_cmd_t r, col_cmd_t c);
    int b;
    b = int'(r.bank);
    if (r.op == ROW_ACT) begin
      hit_count[b]  = miss_count[b];
      miss_count[b] = 0;
    end
    if (r.op == ROW_PRE) begin
      miss_count[b] += hit_count[b];
      hit_count[b] = 0;
    end
    if (r.op == ROW_PREA) begin
      for (int x = 0; x < NUM_BANKS; x++) begin
        miss_count[x] += hit_count[x];
        hit_count[x] = 0;
      end
    end
    if (c.op == COL_RD) hit_count[int'(c.bank)]--;
  endtask

  // busy extensions come in runs, some past the limit
  int busy_run;
  bit busy_phase;

  task automatic drive_busy();
    if (busy_run > 0) begin
      busy_run--;
      dev_busy = 1'b1;
    end else begin
      dev_busy = 1'b0;
      if (busy_phase && (ref_busy || refpb_busy != '0) && $urandom_range(99) < 4)
        busy_run = $urandom_range(1, 2 * int'(cfg_refresh.busy_limit) + 4);
    end
  endtask

  // temperature input: held values and glitches shorter than the stable time
  int temp_target;
  int temp_glitch;

  task automatic drive_temp();
    if (temp_glitch > 0) begin
      temp_glitch--;
      if (temp_glitch == 0) temp_rate = 2'(temp_target);
    end else if ($urandom_range(999) < 3 && cfg_refresh.temp_stable > 4) begin
      temp_rate   = 2'($urandom_range(3));
      temp_glitch = $urandom_range(1, int'(cfg_refresh.temp_stable) - 3);
    end else begin
      temp_rate = 2'(temp_target);
    end
  endtask

  // outputs as they were in the cycle being modelled
  logic [NUM_BANKS-1:0] snap_hits;
  logic [NUM_BANKS-1:0] snap_any;
  logic snap_urgent;
  logic snap_ext_valid;
  logic [15:0] snap_ext_cycles;
  logic snap_timeout;

  // independent model of the refresh accounting
  cfg_timing_t model_active;
  bit model_pending;
  int balance;
  int next_tick;
  int now;
  int round_done[NUM_BANKS];
  int round_count;
  bit expect_commit_done;
  int commit_time;
  int ext_pulses;
  int ext_longest;
  int timeout_pulses;
  int refresh_commands;
  int max_owed;
  int max_ahead;
  int forced_precharges;
  int steered_refpb;
  int pulled_in_refreshes;
  int commits_done;
  bit prev_enable;
  bit prev_mode;

  // temperature model: raw samples and the accepted code, seen four cycles later
  int raw_prev;
  int raw_run;
  int accepted;
  int accepted_delay[FILTER_LATENCY];
  int filter_changes;
  int filter_glitches;

  function automatic int shift_of(int code);
    return (code >= 2) ? 2 : code;
  endfunction

  function automatic int model_interval();
    int interval;
    int shift;
    shift = shift_of(accepted_delay[FILTER_LATENCY-1]) + (fallback ? 2 : 0);
    interval = int'(model_active.trefi);
    if (cfg_refresh.per_bank) interval = interval / NUM_BANKS;
    interval = interval >> shift;
    return (interval < 1) ? 1 : interval;
  endfunction

  task automatic model_reset();
    model_active = TIMING_DEFAULT;
    model_pending = 1'b0;
    balance = 0;
    next_tick = 0;
    for (int b = 0; b < NUM_BANKS; b++) round_done[b] = 0;
    round_count = 0;
    expect_commit_done = 1'b0;
    ext_pulses = 0;
    ext_longest = 0;
    timeout_pulses = 0;
    refresh_commands = 0;
    prev_enable = 1'b0;
    prev_mode = cfg_refresh.per_bank;
    raw_prev = 0;
    raw_run = 0;
    accepted = 0;
    for (int i = 0; i < FILTER_LATENCY; i++) accepted_delay[i] = 0;
  endtask

  // checks on the state before this cycle's commands
  task automatic check_before();
    int owed;
    int ahead;
    owed  = (balance > 0) ? balance : 0;
    ahead = (balance < 0) ? -balance : 0;
    if (int'(status.owed) != owed || int'(status.pulled_in) != ahead)
      fail($sformatf(
           "cycle %0d: status owed %0d ahead %0d, model balance %0d",
           now,
           status.owed,
           status.pulled_in,
           balance
           ));
    if (int'(status.rate_shift) != shift_of(accepted_delay[FILTER_LATENCY-1]) + (fallback ? 2 : 0))
      fail($sformatf("cycle %0d: rate shift %0d", now, status.rate_shift));
    if (active !== model_active) fail($sformatf("cycle %0d: active timing set differs", now));
    if (tim_commit_done !== expect_commit_done)
      fail($sformatf(
           "cycle %0d: commit done %0b, model %0b", now, tim_commit_done, expect_commit_done));
    if (int'(status.busy_ext_count) != ext_pulses || int'(status.busy_ext_max) != ext_longest ||
        int'(status.busy_timeout_count) != timeout_pulses)
      fail($sformatf(
           "cycle %0d: busy status %0d/%0d/%0d, model %0d/%0d/%0d",
           now,
           status.busy_ext_count,
           status.busy_ext_max,
           status.busy_timeout_count,
           ext_pulses,
           ext_longest,
           timeout_pulses
           ));
    if (int'(status.ref_count) != refresh_commands)
      fail($sformatf("cycle %0d: ref count %0d, model %0d", now, status.ref_count, refresh_commands
           ));
    if (temp_shift !== 2'(shift_of(accepted_delay[FILTER_LATENCY-1])))
      fail($sformatf(
           "cycle %0d: temp shift %0d, model %0d",
           now,
           temp_shift,
           shift_of(
               accepted_delay[FILTER_LATENCY-1]
           )
           ));
    if (!enable && req_valid) fail($sformatf("cycle %0d: request while disabled", now));
    if (model_pending && cfg_refresh.per_bank && enable && now - commit_time > COMMIT_DEADLINE)
      fail($sformatf(
           "cycle %0d: commit pending for %0d cycles in per-bank mode", now, now - commit_time));
  endtask

  // the update for the cycle that has just been clocked
  task automatic model_update(row_cmd_t r, logic gnt);
    int interval;
    bit own;
    int limit;
    int b;
    limit = int'(cfg_refresh.postpone_max);
    b = int'(r.bank);

    // what the engine asked for and got
    own = gnt && (cfg_refresh.per_bank ? r.op == ROW_REFPB : r.op == ROW_REF);
    if (gnt && r.op == ROW_PRE && snap_hits[b]) begin
      forced_precharges++;
      if (balance < limit - 1 || balance <= 0)
        fail($sformatf("cycle %0d: PRE of bank %0d with hits, not urgent", now, b));
    end
    // urgent at the limit, and never more than one short of it
    if (gnt && ((balance >= limit && balance > 0 && !snap_urgent) ||
                (snap_urgent && (balance < limit - 1 || balance <= 0))))
      fail($sformatf("cycle %0d: urgent %0b with balance %0d", now, snap_urgent, balance));
    if (own && balance <= 0) begin
      pulled_in_refreshes++;
      if (snap_any != '0) fail($sformatf("cycle %0d: pulled in with requests queued", now));
    end
    if (gnt && r.op == ROW_REF && !cfg_refresh.per_bank && (balance < limit - 1 || balance <= 0) &&
        snap_any != '0)
      fail($sformatf("cycle %0d: all-bank REF not urgent and not idle", now));
    if (gnt && r.op == ROW_REFPB) begin
      if (round_done[b] != round_count)
        fail($sformatf("cycle %0d: bank %0d refreshed twice in one round", now, b));
      round_done[b] = round_count + 1;
      if (!snap_any[b]) steered_refpb++;
      begin
        bit complete;
        complete = 1'b1;
        for (int x = 0; x < NUM_BANKS; x++) if (round_done[x] == round_count) complete = 1'b0;
        if (complete) round_count++;
      end
    end

    // ticks, from the rule alone
    interval = model_interval();
    if (!enable || cfg_refresh.per_bank != prev_mode) begin
      next_tick = now + 1 + interval;
      if (cfg_refresh.per_bank != prev_mode) balance = 0;
    end else begin
      if (next_tick > now + interval) next_tick = now + interval;
      if (now == next_tick) begin
        if (balance < 31) balance++;
        next_tick = now + interval;
      end
      if (own) balance--;
      // an all-bank REF in per-bank mode counts as one REFpb of every bank
      if (gnt && r.op == ROW_REF && cfg_refresh.per_bank) begin
        balance -= NUM_BANKS;
        if (balance < -int'(cfg_refresh.pullin_max)) balance = -int'(cfg_refresh.pullin_max);
      end
    end
    prev_mode = cfg_refresh.per_bank;

    if (balance > max_owed) max_owed = balance;
    if (-balance > max_ahead) max_ahead = -balance;
    if (balance > (limit > 0 ? limit : 1))
      fail($sformatf("cycle %0d: %0d refreshes owed, limit %0d", now, balance, limit));
    if (-balance > int'(cfg_refresh.pullin_max))
      fail($sformatf(
           "cycle %0d: %0d refreshes ahead, limit %0d", now, -balance, cfg_refresh.pullin_max));

    // shadow commit at the next all-bank REF from any source
    expect_commit_done = 1'b0;
    if (model_pending && r.op == ROW_REF) begin
      model_active = shadow;
      model_pending = 1'b0;
      expect_commit_done = 1'b1;
      commits_done++;
    end
    if (tim_commit) begin
      if (!model_pending) commit_time = now;
      model_pending = 1'b1;
    end

    // status inputs
    if (snap_ext_valid) begin
      ext_pulses++;
      if (int'(snap_ext_cycles) > ext_longest) ext_longest = int'(snap_ext_cycles);
    end
    if (snap_timeout) timeout_pulses++;
    if (r.op inside {ROW_REF, ROW_REFPB}) refresh_commands++;

    // temperature filter: a code is taken once it has been stable for the stable time
    for (int i = FILTER_LATENCY - 1; i > 0; i--) accepted_delay[i] = accepted_delay[i-1];
    if (int'(temp_rate) == raw_prev) raw_run++;
    else begin
      if (raw_run > 0 && raw_run < int'(cfg_refresh.temp_stable) + 1) filter_glitches++;
      raw_run = 1;
    end
    raw_prev = int'(temp_rate);
    if (raw_run >= ((cfg_refresh.temp_stable > 0) ? int'(cfg_refresh.temp_stable) : 1) + 1) begin
      if (accepted != raw_prev) filter_changes++;
      accepted = raw_prev;
    end
    accepted_delay[0] = accepted;
  endtask

  task automatic run_cycles(int cycles);
    row_cmd_t r;
    col_cmd_t c;
    logic gnt;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      check_before();
      arrivals();
      drive_busy();
      drive_temp();
      #0.1;
      schedule(r, c, gnt);
      row_cmd = r;
      col_cmd = c;
      req_gnt = gnt;
      snap_hits = queued_hits;
      snap_any = queued_any;
      snap_urgent = req_urgent;
      snap_ext_valid = busy_ext_valid;
      snap_ext_cycles = busy_ext_cycles;
      snap_timeout = busy_timeout;
      #0.1;
      if (req_gnt && !req_valid)
        fail($sformatf("cycle %0d: request withdrawn after its grant", now));
      @(posedge clk);
      #0.1;
      model_update(r, gnt);
      apply_schedule(r, c);
      tim_commit = 1'b0;
      now++;
    end
  endtask

  // each phase starts from reset, runs the initialization REF with a commit, then traffic
  task automatic start_phase(bit per_bank, int postpone, int pullin, int trefi, int stable,
                             int busy_limit);
    @(negedge clk);
    rst_n = 1'b0;
    enable = 1'b0;
    row_cmd = '0;
    col_cmd = '0;
    req_gnt = 1'b0;
    tim_commit = 1'b0;
    fallback = 1'b0;
    busy_run = 0;
    dev_busy = 1'b0;
    cfg_refresh = REFRESH_DEFAULT;
    cfg_refresh.per_bank = per_bank;
    cfg_refresh.postpone_max = 4'(postpone);
    cfg_refresh.pullin_max = 4'(pullin);
    cfg_refresh.temp_stable = 16'(stable);
    cfg_refresh.busy_limit = 16'(busy_limit);
    temp_target = 0;
    temp_glitch = 0;
    temp_rate = 2'd0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      hit_count[b]  = 0;
      miss_count[b] = 0;
    end
    traffic = T_IDLE;
    stream_bank = 0;
    stream_left = 64;
    model_reset();
    shadow = TIMING_DEFAULT;
    shadow.trefi = 16'(trefi);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // initialization: PREA and one REF, which loads the committed set
    init_active = 1'b1;
    init_prea_done = 1'b0;
    init_ref_done = 1'b0;
    tim_commit = 1'b1;
    run_cycles(200);
    if (!init_ref_done) fail("initialization REF never allowed");
    init_active = 1'b0;
    enable = 1'b1;
  endtask

  task automatic phase_traffic(int cycles, traffic_e first, traffic_e second, int period);
    for (int done = 0; done < cycles; done += period) begin
      traffic = ((done / period) % 2 == 0) ? first : second;
      run_cycles(period);
    end
  endtask

  task automatic report_phase(string name);
    $display(
        "tb_refresh: %s: max owed %0d, max ahead %0d, forced PRE %0d, REFpb to idle banks %0d, pulled in %0d, rounds %0d, ext %0d, timeouts %0d, commits %0d, errors %0d",
        name, max_owed, max_ahead, forced_precharges, steered_refpb, pulled_in_refreshes,
        round_count, ext_pulses, timeout_pulses, commits_done, errors);
  endtask

  task automatic clear_marks();
    max_owed = 0;
    max_ahead = 0;
    forced_precharges = 0;
    steered_refpb = 0;
    pulled_in_refreshes = 0;
    commits_done = 0;
  endtask

  task automatic need(bit condition, string what);
    if (!condition) fail($sformatf("not exercised: %s", what));
  endtask

  initial begin
    errors = 0;
    now = 0;
    enable = 1'b0;
    busy_phase = 1'b0;
    filter_changes = 0;
    filter_glitches = 0;
    cfg_refresh = REFRESH_DEFAULT;
    shadow = TIMING_DEFAULT;
    temp_rate = '0;
    fallback = 1'b0;
    dev_busy = 1'b0;
    init_active = 1'b0;
    model_reset();

    // all-bank, idle and random traffic: pull-in to the limit and postponement
    clear_marks();
    start_phase(1'b0, 8, 4, 400, 50, 40);
    phase_traffic(PHASE_CYCLES, T_IDLE, T_RANDOM, 2000);
    report_phase("all-bank 1X");
    need(max_ahead == 4, "all-bank pull-in limit");
    need(commits_done == 1, "commit at the initialization REF");

    // all-bank, never idle, then 4X with REFs owed
    clear_marks();
    start_phase(1'b0, 3, 2, 400, 50, 40);
    phase_traffic(PHASE_CYCLES / 2, T_RANDOM, T_ALL_HITS, 1000);
    need(max_owed >= 2, "all-bank postponement up to the urgent point");
    temp_target = 3;
    phase_traffic(PHASE_CYCLES / 2, T_RANDOM, T_ALL_HITS, 1000);
    report_phase("all-bank to 4X");

    // per-bank, streaming at 1X
    clear_marks();
    start_phase(1'b1, 8, 8, 1562, 50, 40);
    phase_traffic(PHASE_CYCLES, T_STREAM, T_STREAM, 1000);
    report_phase("per-bank stream");
    need(steered_refpb > 0, "REFpb steered to idle banks");

    // per-bank, random and idle at 2X with busy extensions
    clear_marks();
    busy_phase = 1'b1;
    start_phase(1'b1, 4, 3, 1562, 20, 12);
    temp_target = 1;
    phase_traffic(PHASE_CYCLES, T_RANDOM, T_IDLE, 1500);
    report_phase("per-bank 2X");
    need(max_ahead == 3, "per-bank pull-in limit");
    need(ext_pulses > 0 && timeout_pulses > 0, "busy extension and time-out");

    // per-bank, hits everywhere: postponement and forced precharges, then 4X
    clear_marks();
    busy_phase = 1'b0;
    start_phase(1'b1, 6, 2, 1562, 30, 40);
    phase_traffic(PHASE_CYCLES / 2, T_ALL_HITS, T_ALL_HITS, 1000);
    need(max_owed >= 5, "per-bank postponement up to the urgent point");
    need(forced_precharges > 0, "forced precharge at the limit");
    temp_target = 2;
    phase_traffic(PHASE_CYCLES / 2, T_ALL_HITS, T_STREAM, 1000);
    report_phase("per-bank to 4X");

    // shadow commits while running, in both modes
    for (int mode = 0; mode < 2; mode++) begin
      clear_marks();
      start_phase(mode[0], 8, 4, (mode != 0) ? 1562 : 400, 50, 40);
      for (int k = 0; k < 4; k++) begin
        traffic = T_RANDOM;
        run_cycles(2000);
        shadow.trefi = (mode != 0) ? 16'($urandom_range(1200, 2000)) :
            16'($urandom_range(300, 1600));
        shadow.trfc = 10'($urandom_range(40, 90));
        tim_commit = 1'b1;
        run_cycles(PHASE_CYCLES / 8);
      end
      report_phase((mode != 0) ? "per-bank commit" : "all-bank commit");
      need(commits_done == 5, "every commit loaded");
    end

    $display("tb_refresh: temperature filter %0d changes, %0d glitches", filter_changes,
             filter_glitches);
    need(filter_changes >= 3 && filter_glitches > 10, "temperature filter");
    if (errors != 0) $error("tb_refresh: FAILED with %0d errors", errors);
    else $display("tb_refresh: PASSED");
    $finish;
  end

endmodule
