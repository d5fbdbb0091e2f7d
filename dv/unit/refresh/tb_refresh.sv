module tb_refresh;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;
  parameter int unsigned PHASE_CYCLES = 40000;

  localparam int unsigned QUEUE_CAP = 6;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int COMMIT_DEADLINE = 3000;
  localparam int FILTER_LATENCY = 4;
  localparam int LOW_NONE = 2047;
  localparam int EPOCH_TICKS = 16384 * NUM_BANKS;
  localparam int BALANCE_MAX = 1023;
  // refreshes of a bank between two visits of one row in the retention check
  localparam int RETENTION_SWEEP = 8;
  localparam int PAY_DOWN_REFS = 2;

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
  logic                                       self_refresh;
  logic         [          1:0]               temp_rate;
  logic                                       dev_busy;
  logic         [NUM_BANKS-1:0]               queued_hits;
  logic         [NUM_BANKS-1:0]               queued_any;
  row_cmd_t                                   row_cmd;
  col_cmd_t                                   col_cmd;
  logic                                       req_gnt;
  logic                                       recovery;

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
  logic         [NUM_BANKS-1:0]               bank_idle;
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
  logic                                       urgent;
  ref_status_t                                status;

  // The choice and the grant reach the tracker and the engine from the scheduler's register a
  // cycle later, and the model follows the engine from there.
  row_cmd_t                                   row_cmd_q;
  col_cmd_t                                   col_cmd_q;
  logic                                       req_gnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_cmd_q <= '0;
      col_cmd_q <= '0;
      req_gnt_q <= 1'b0;
    end else begin
      row_cmd_q <= row_cmd;
      col_cmd_q <= col_cmd;
      req_gnt_q <= req_gnt;
    end
  end

  bhm_temp_filter u_filter (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .temp_rate_i (temp_rate),
      .stable_i    (cfg_refresh.temp_stable),
      .temp_shift_o(temp_shift)
  );

  // the decode that the scheduler registers beside the commands
  logic [NUM_BANKS-1:0] row_flight_bank;
  logic                 row_flight_act;
  logic                 row_flight_pc;
  logic                 row_flight_prea;
  logic [NUM_BANKS-1:0] col_flight_bank;
  logic                 col_flight_rd;
  logic                 col_flight_wr;
  logic                 col_flight_auto;

  flight_register #(
      .NUM_BANKS(NUM_BANKS)
  ) u_flight (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .row_cmd_i (row_cmd),
      .col_cmd_i (col_cmd),
      .row_bank_o(row_flight_bank),
      .row_act_o (row_flight_act),
      .row_pc_o  (row_flight_pc),
      .row_prea_o(row_flight_prea),
      .col_bank_o(col_flight_bank),
      .col_rd_o  (col_flight_rd),
      .col_wr_o  (col_flight_wr),
      .col_auto_o(col_flight_auto)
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
      .row_cmd_i        (row_cmd_q),
      .col_cmd_i        (col_cmd_q),
      .row_flight_bank_i(row_flight_bank),
      .row_flight_act_i (row_flight_act),
      .row_flight_pc_i  (row_flight_pc),
      .row_flight_prea_i(row_flight_prea),
      .col_flight_bank_i(col_flight_bank),
      .col_flight_rd_i  (col_flight_rd),
      .col_flight_wr_i  (col_flight_wr),
      .col_flight_auto_i(col_flight_auto),
      .bank_open_o      (bank_open),
      .open_row_o       (open_row),
      .act_ok_o         (act_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .refpb_ok_o       (refpb_ok),
      .bank_idle_o      (bank_idle),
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
      .self_refresh_i   (self_refresh),
      .bank_open_i      (bank_open),
      .pre_ok_i         (pre_ok),
      .refpb_ok_i       (refpb_ok),
      .bank_idle_i      (bank_idle),
      .prea_ok_i        (prea_ok),
      .ref_ok_i         (ref_ok),
      .ref_busy_i       (ref_busy),
      .refpb_busy_i     (refpb_busy),
      .queued_hits_i    (queued_hits),
      .queued_any_i     (queued_any),
      .weak_pending_i   (1'b0),
      .row_cmd_i        (row_cmd_q),
      .req_valid_o      (req_valid),
      .req_cmd_o        (req_cmd),
      .req_urgent_o     (req_urgent),
      .req_gnt_i        (req_gnt_q),
      .hold_o           (hold),
      .busy_ext_valid_i (busy_ext_valid),
      .busy_ext_cycles_i(busy_ext_cycles),
      .busy_timeout_i   (busy_timeout),
      .parity_recovery_i(recovery),
      .urgent_o         (urgent),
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
    if (self_refresh) return;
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
  localparam int PD_IDLE = 64;

  bit pd_phase;
  bit in_pd;
  int pd_idle_count;
  int pd_entries;
  int pd_urgent_exits;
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

    if (self_refresh || recovery) return;

    // power-down: PDE after an idle time with nothing owed or urgent, PDX once either holds
    if (pd_phase) begin
      if (in_pd) begin
        if ((urgent || status.owed != '0) && pdx_ok) begin
          r.op  = ROW_PDX;
          in_pd = 1'b0;
          if (status.owed == '0) pd_urgent_exits++;
        end
        r.par = row_parity(r);
        return;
      end
      if (pd_idle_count >= PD_IDLE && pde_ok) begin
        r.op          = ROW_PDE;
        in_pd         = 1'b1;
        pd_idle_count = 0;
        pd_entries++;
        r.par = row_parity(r);
        return;
      end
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

  // parity recoveries stop every command for a while
  bit recovery_phase;
  int recovery_left;
  int recoveries;

  task automatic drive_recovery();
    if (recovery_left > 0) begin
      recovery_left--;
      recovery = 1'b1;
    end else begin
      recovery = 1'b0;
      if (recovery_phase && $urandom_range(499) == 0) begin
        recovery_left = $urandom_range(60, 160);
        recoveries++;
      end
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
  logic [NUM_BANKS-1:0] grant_hits;
  logic [NUM_BANKS-1:0] grant_any;
  logic grant_urgent;
  int snap_limit;
  int grant_limit;
  int snap_balance;
  int grant_balance;
  bit snap_paying;
  bit grant_paying;
  logic snap_ext_valid;
  logic [15:0] snap_ext_cycles;
  logic snap_timeout;
  logic snap_ref_busy;

  // independent model of the refresh accounting, in bank intervals
  cfg_timing_t model_active;
  bit model_pending;
  int balance;
  int phase;
  bit close;
  bit paying;
  bit model_per_bank;
  bit recovering;
  int postpone_seen;
  bit record_pending;
  int reach_pending;
  int clamp_pending;
  int shift_seen;
  int round_banks;
  int low_now;
  int low_last;
  int epoch;
  int limit;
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
  int paid_down;
  int steered_refpb;
  int pulled_in_refreshes;
  int commits_done;
  int all_bank_phases;
  int mode_switches;
  bit prev_enable;
  bit left_last;
  int left_banks;
  int late_refpb;
  int late_mid_round;

  // each bank's own debt in bank intervals, from the ticks and the commands on the port
  int debt[NUM_BANKS];
  int debt_checks;

  // a REF_CTRL write that clears PER_BANK in the cycle a REFpb is chosen
  bit drop_on_refpb;
  int refpb_drops;

  // rows age by the rate; a row is refreshed at each refresh of its bank
  longint age;
  longint refresh_age[NUM_BANKS][$];
  int refresh_allowance[NUM_BANKS][$];
  int refresh_trefi[NUM_BANKS][$];
  int retention_checks;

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

  function automatic int model_shift();
    return shift_of(accepted_delay[FILTER_LATENCY-1]) + (fallback ? 2 : 0);
  endfunction

  function automatic int postpone_floor();
    return (cfg_refresh.postpone_max == 0) ? 1 : int'(cfg_refresh.postpone_max);
  endfunction

  // ceiling division, so that part of an interval counts as a whole command
  function automatic int commands_of(int fine, bit per_bank);
    if (per_bank) return fine;
    return (fine >= 0) ? (fine + NUM_BANKS - 1) / NUM_BANKS : -((-fine) / NUM_BANKS);
  endfunction

  function automatic bit per_bank_fits(int shift);
    int least;
    least = (postpone_floor() == 1) ? 24 : 16;
    return longint'(model_active.trefi) >= (longint'(least) << (BANK_W + shift));
  endfunction

  task automatic model_reset();
    model_active = TIMING_DEFAULT;
    model_pending = 1'b0;
    balance = 0;
    phase = 0;
    close = 1'b0;
    paying = 1'b0;
    model_per_bank = 1'b0;
    recovering = 1'b0;
    postpone_seen = 0;
    record_pending = 1'b0;
    reach_pending = 0;
    clamp_pending = 0;
    shift_seen = 0;
    round_banks = 0;
    low_now = LOW_NONE;
    low_last = LOW_NONE;
    epoch = 0;
    limit = 1;
    for (int b = 0; b < NUM_BANKS; b++) round_done[b] = 0;
    round_count = 0;
    expect_commit_done = 1'b0;
    ext_pulses = 0;
    ext_longest = 0;
    timeout_pulses = 0;
    refresh_commands = 0;
    prev_enable = 1'b0;
    left_last = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) debt[b] = 0;
    raw_prev = 0;
    raw_run  = 0;
    accepted = 0;
    for (int i = 0; i < FILTER_LATENCY; i++) accepted_delay[i] = 0;
    age = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      refresh_age[b].delete();
      refresh_allowance[b].delete();
      refresh_trefi[b].delete();
    end
  endtask

  // a row of the bank is visited again RETENTION_SWEEP refreshes later, and may exceed the sweep
  // by the postponement limit in all-bank intervals, one at a limit of zero
  task automatic bank_refreshed(int b);
    int n;
    int allowance;
    int trefi;
    longint bound;
    refresh_age[b].push_back(age);
    refresh_allowance[b].push_back(postpone_floor());
    refresh_trefi[b].push_back(int'(model_active.trefi));
    n = refresh_age[b].size();
    if (n > RETENTION_SWEEP) begin
      allowance = refresh_allowance[b][0];
      if (refresh_allowance[b][n-1] > allowance) allowance = refresh_allowance[b][n-1];
      trefi = 0;
      foreach (refresh_trefi[b][i]) if (refresh_trefi[b][i] > trefi) trefi = refresh_trefi[b][i];
      bound = longint'(RETENTION_SWEEP + allowance) * longint'(trefi);
      retention_checks++;
      if (age - refresh_age[b][0] > bound)
        fail($sformatf(
             "cycle %0d: bank %0d refreshed %0d age units after its row's last visit, limit %0d",
             now,
             b,
             age - refresh_age[b][0],
             bound
             ));
      void'(refresh_age[b].pop_front());
      void'(refresh_allowance[b].pop_front());
      void'(refresh_trefi[b].pop_front());
    end
  endtask

  // checks on the state before this cycle's commands
  task automatic check_before();
    int commands;
    int owed;
    int ahead;
    commands = commands_of(balance, model_per_bank);
    owed = (commands > 0) ? commands : 0;
    ahead = (commands < 0) ? -commands : 0;
    if (owed > 31) owed = 31;
    if (ahead > 31) ahead = 31;
    if (int'(status.owed) != owed || int'(status.pulled_in) != ahead)
      fail($sformatf(
           "cycle %0d: status owed %0d ahead %0d, model balance %0d (%s)",
           now,
           status.owed,
           status.pulled_in,
           balance,
           model_per_bank ? "per-bank" : "all-bank"
           ));
    if (int'(status.rate_shift) != model_shift())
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
    begin
      int engine_reach;
      engine_reach = int'(u_refresh.balance_q) +
          (u_refresh.per_bank_q ? int'(u_refresh.round_done_q) : 0);
      debt_checks++;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (debt[b] > engine_reach)
          fail($sformatf(
               "cycle %0d: bank %0d owes %0d bank intervals, the engine counts %0d",
               now,
               b,
               debt[b],
               engine_reach
               ));
      end
    end
    if (urgent !== (enable && !self_refresh && (balance >= limit || (balance + 1 == limit && close))))
      fail($sformatf(
           "cycle %0d: urgent %0b, model balance %0d limit %0d close %0b",
           now,
           urgent,
           balance,
           limit,
           close
           ));
    if ((!enable || self_refresh) && (req_valid || hold != '0))
      fail($sformatf("cycle %0d: request or hold while stopped", now));
    if (enable && !self_refresh && paying && !model_per_bank && hold != '1)
      fail($sformatf("cycle %0d: hold %h while REFs are paid down", now, hold));
    if (model_pending && cfg_refresh.per_bank && model_per_bank && enable && !self_refresh &&
        now - commit_time > COMMIT_DEADLINE)
      fail($sformatf(
           "cycle %0d: commit pending for %0d cycles in per-bank mode", now, now - commit_time));
  endtask

  // the update for the cycle that has just been clocked
  task automatic model_update(row_cmd_t r, logic gnt);
    bit running;
    bit own;
    bit tick;
    bit wanted;
    bit leave;
    bit waiting;
    bit enter;
    bit refpb;
    bit ref_all;
    int shift;
    int step;
    int b;
    int urgent_floor;
    bit urgent_now;
    bit paying_next;
    int commands_before;
    int commands_after;
    int sum;
    int floor_value;
    int clamp;
    int reach;
    int seen;
    int least;
    int base;
    int less_round;
    bit recovering_before;
    bit lowered;
    int phase_before;
    running = enable && !self_refresh;
    lowered = int'(cfg_refresh.postpone_max) < postpone_seen;
    b = int'(r.bank);
    shift = shift_seen;
    shift_seen = model_shift();
    step = NUM_BANKS << shift;
    commands_before = commands_of(balance, model_per_bank);
    refpb = gnt && r.op == ROW_REFPB;
    ref_all = gnt && r.op == ROW_REF;
    own = model_per_bank ? refpb : ref_all;

    // Once urgent in all-bank refresh, the engine stays urgent while a REF is owed and the
    // balance is above the limit less two all-bank intervals.
    urgent_now = balance >= limit || (balance + 1 == limit && close);
    paying_next = urgent_now ||
        (paying && balance > 0 && balance > limit - PAY_DOWN_REFS * int'(NUM_BANKS));

    // what the engine asked for and got, against the balance and limit of the cycle of the
    // choice, because a limit written or a mode left meanwhile moves them before the grant
    urgent_floor = grant_limit;
    if (gnt && paying && !grant_urgent)
      fail($sformatf("cycle %0d: not urgent while paying down, balance %0d", now, balance));
    if (ref_all && paying && !urgent_now) paid_down++;
    if (gnt && r.op == ROW_PRE && grant_hits[b]) begin
      forced_precharges++;
      if (!grant_urgent)
        fail($sformatf("cycle %0d: PRE of bank %0d with hits, not urgent", now, b));
    end
    if (gnt && ((grant_balance >= urgent_floor && !grant_urgent) ||
                (grant_urgent && grant_balance < urgent_floor - 1 && !grant_paying)))
      fail($sformatf(
           "cycle %0d: urgent %0b with balance %0d, limit %0d",
           now,
           grant_urgent,
           grant_balance,
           urgent_floor
           ));
    if (own && commands_before <= 0) begin
      pulled_in_refreshes++;
      if (grant_any != '0 && !grant_urgent)
        fail($sformatf("cycle %0d: pulled in with requests queued", now));
    end
    if (ref_all && !model_per_bank && commands_before <= 0 && grant_any != '0 && !grant_urgent)
      fail($sformatf("cycle %0d: all-bank REF not owed, not urgent and not idle", now));
    // A REFpb chosen in the cycle per-bank refresh is left arrives in all-bank refresh. It
    // belongs to the round already given back, so it pays nothing and starts no round.
    if (refpb && !model_per_bank) begin
      if (!left_last) fail($sformatf("cycle %0d: REFpb in all-bank refresh", now));
      late_refpb++;
      if (left_banks + 1 < NUM_BANKS) late_mid_round++;
    end
    if (refpb && model_per_bank) begin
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

    // retention, from the commands on the port
    if (r.op == ROW_REFPB) bank_refreshed(b);
    if (r.op == ROW_REF) for (int x = 0; x < NUM_BANKS; x++) bank_refreshed(x);
    if (r.op == ROW_REFPB) debt[b] -= NUM_BANKS;
    if (r.op == ROW_REF) for (int x = 0; x < NUM_BANKS; x++) debt[x] -= NUM_BANKS;

    // bank intervals, with the remainder kept
    phase_before = phase;
    tick = running && phase + step >= int'(model_active.trefi);
    if (!enable) phase = 0;
    else if (running) begin
      phase = phase + step - (tick ? int'(model_active.trefi) : 0);
      if (phase >= int'(model_active.trefi)) phase = int'(model_active.trefi) - 1;
    end

    // mode in use
    wanted  = cfg_refresh.per_bank && per_bank_fits(shift);
    leave   = running && model_per_bank && !wanted;
    waiting = !model_per_bank && wanted && balance >= postpone_floor();
    enter   = running && !model_per_bank && wanted && !waiting && !snap_ref_busy;

    // balance and round
    if (tick) for (int x = 0; x < NUM_BANKS; x++) debt[x]++;
    sum   = balance + int'(tick) - int'(refpb && model_per_bank) - (ref_all ? NUM_BANKS : 0);
    reach = balance + (model_per_bank ? round_banks : 0);
    if (ref_all && model_per_bank && round_banks != 0) reach -= NUM_BANKS;
    if (refpb && model_per_bank) round_banks = (round_banks + 1 == NUM_BANKS) ? 0 : round_banks + 1;
    if (leave) begin
      sum += round_banks;
      left_banks  = round_banks;
      round_banks = 0;
      round_count++;
      for (int x = 0; x < NUM_BANKS; x++) round_done[x] = round_count;
      mode_switches++;
    end
    if (enter) mode_switches++;
    left_last = leave;
    if (leave) model_per_bank = 1'b0;
    if (enter) model_per_bank = 1'b1;
    floor_value = model_per_bank ? -int'(cfg_refresh.pullin_max) :
        1 - (int'(cfg_refresh.pullin_max) + 1) * NUM_BANKS;
    clamp = (sum < floor_value) ? floor_value - sum : 0;
    if (sum < floor_value) sum = floor_value;
    if (sum > BALANCE_MAX) sum = BALANCE_MAX;
    balance = sum;

    // lowest reach in this epoch and the last, raised by credit given up; the refresh and the
    // credit reach the low points a cycle later
    least = (low_now < low_last) ? low_now : low_last;
    seen = low_now;
    if (record_pending && reach_pending < seen) seen = reach_pending;
    if (seen != LOW_NONE)
      seen = (seen + clamp_pending > LOW_NONE) ? LOW_NONE : seen + clamp_pending;
    if (low_last != LOW_NONE)
      low_last = (low_last + clamp_pending > LOW_NONE) ? LOW_NONE : low_last + clamp_pending;
    low_now = seen;
    if (tick) begin
      epoch++;
      if (epoch == EPOCH_TICKS) begin
        epoch = 0;
        low_last = seen;
        low_now = LOW_NONE;
      end
    end
    record_pending = refpb || ref_all;
    reach_pending = reach;
    clamp_pending = clamp;
    less_round = (postpone_floor() - 1) * NUM_BANKS;
    base = model_per_bank ? postpone_floor() : less_round + 1;
    limit = (least + less_round < base) ? least + less_round : base;
    if (running) close = phase_before + step * 17 >= int'(model_active.trefi) * (tick ? 2 : 1);
    paying = running && !model_per_bank && paying_next;

    commands_after = commands_of(balance, model_per_bank);
    recovering_before = recovering || lowered || leave || recovery;
    if (commands_after > postpone_floor() || lowered || leave || recovery) recovering = 1'b1;
    else if (balance < limit) recovering = 1'b0;
    postpone_seen = int'(cfg_refresh.postpone_max);
    if (commands_after > max_owed) max_owed = commands_after;
    if (-commands_after > max_ahead) max_ahead = -commands_after;
    if (!model_per_bank && enable) all_bank_phases++;
    if (commands_after > postpone_floor() && commands_before <= postpone_floor() && !recovering_before &&
        !leave && !enter)
      fail($sformatf(
           "cycle %0d: %0d refreshes owed, limit %0d", now, commands_after, cfg_refresh.postpone_max
           ));
    if (-commands_after > int'(cfg_refresh.pullin_max))
      fail($sformatf(
           "cycle %0d: %0d refreshes ahead, limit %0d", now, -commands_after, cfg_refresh.pullin_max
           ));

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

    // rows do not age in self-refresh
    if (!self_refresh) age += longint'(1) << shift_seen;
  endtask

  task automatic run_cycles(int cycles);
    row_cmd_t r;
    col_cmd_t c;
    logic gnt;
    row_cmd_t r_seen;
    logic gnt_seen;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      check_before();
      drive_recovery();
      if (pd_phase && !in_pd)
        pd_idle_count = (status.owed == '0 && !urgent && queued_any == '0) ? pd_idle_count + 1 : 0;
      arrivals();
      drive_busy();
      drive_temp();
      #0.1;
      schedule(r, c, gnt);
      if (drop_on_refpb && gnt && r.op == ROW_REFPB) begin
        cfg_refresh.per_bank = 1'b0;
        drop_on_refpb = 1'b0;
        refpb_drops++;
      end
      row_cmd = r;
      col_cmd = c;
      req_gnt = gnt;
      grant_hits = snap_hits;
      grant_any = snap_any;
      grant_urgent = snap_urgent;
      grant_limit = snap_limit;
      grant_balance = snap_balance;
      grant_paying = snap_paying;
      snap_hits = queued_hits;
      snap_any = queued_any;
      snap_urgent = req_urgent;
      snap_limit = limit;
      snap_balance = balance;
      snap_paying = paying;
      snap_ext_valid = busy_ext_valid;
      snap_ext_cycles = busy_ext_cycles;
      snap_timeout = busy_timeout;
      snap_ref_busy = ref_busy;
      #0.1;
      if (req_gnt && !req_valid)
        fail($sformatf("cycle %0d: request withdrawn after its grant", now));
      r_seen   = row_cmd_q;
      gnt_seen = req_gnt_q;
      @(posedge clk);
      #0.1;
      model_update(r_seen, gnt_seen);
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
    self_refresh = 1'b0;
    busy_run = 0;
    dev_busy = 1'b0;
    recovery = 1'b0;
    recovery_left = 0;
    in_pd = 1'b0;
    pd_idle_count = 0;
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
    drop_on_refpb = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) debt[b] = balance;
  endtask

  task automatic phase_traffic(int cycles, traffic_e first, traffic_e second, int period);
    for (int done = 0; done < cycles; done += period) begin
      traffic = ((done / period) % 2 == 0) ? first : second;
      run_cycles(period);
    end
  endtask

  task automatic report_phase(string name);
    $display(
        "tb_refresh: %s: max owed %0d, max ahead %0d, forced PRE %0d, paid-down REF %0d, REFpb to idle banks %0d, pulled in %0d, rounds %0d, ext %0d, timeouts %0d, commits %0d, all-bank cycles %0d, mode switches %0d, errors %0d",
        name, max_owed, max_ahead, forced_precharges, paid_down, steered_refpb,
        pulled_in_refreshes, round_count, ext_pulses, timeout_pulses, commits_done,
        all_bank_phases, mode_switches, errors);
  endtask

  task automatic clear_marks();
    max_owed = 0;
    max_ahead = 0;
    forced_precharges = 0;
    paid_down = 0;
    steered_refpb = 0;
    pulled_in_refreshes = 0;
    commits_done = 0;
    all_bank_phases = 0;
    mode_switches = 0;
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
    self_refresh = 1'b0;
    dev_busy = 1'b0;
    init_active = 1'b0;
    retention_checks = 0;
    debt_checks = 0;
    refpb_drops = 0;
    late_refpb = 0;
    late_mid_round = 0;
    drop_on_refpb = 1'b0;
    recovery = 1'b0;
    recovery_phase = 1'b0;
    recovery_left = 0;
    recoveries = 0;
    pd_phase = 1'b0;
    in_pd = 1'b0;
    pd_entries = 0;
    pd_urgent_exits = 0;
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
    need(paid_down > 0, "all-bank REFs paid down after the urgent point");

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

    // limits, rate and fallback changed at random under traffic
    clear_marks();
    start_phase(1'b1, 8, 8, 1562, 20, 40);
    for (int k = 0; k < 24; k++) begin
      int postpone_pick[5] = '{0, 1, 2, 8, 15};
      int pullin_pick  [4] = '{0, 1, 8, 15};
      cfg_refresh.postpone_max = 4'(postpone_pick[$urandom_range(4)]);
      cfg_refresh.pullin_max = 4'(pullin_pick[$urandom_range(3)]);
      temp_target = $urandom_range(3);
      fallback = (k % 6 == 5) || $urandom_range(9) == 0;
      if (k % 6 == 5) temp_target = 2;
      phase_traffic(3000, T_RANDOM, T_IDLE, 1500);
    end
    report_phase("limit and rate changes");
    need(mode_switches > 0 && all_bank_phases > 0, "per-bank refresh given up and taken again");
    need(retention_checks > 100, "retention checks");

    // a limit of 0 at 4X: REFpb prepared ahead at 8 and 16 banks, all-bank refresh at 32 banks,
    // where the bank interval is 12 cycles
    clear_marks();
    start_phase(1'b1, 0, 4, 1562, 20, 40);
    phase_traffic(PHASE_CYCLES / 4, T_RANDOM, T_ALL_HITS, 1000);
    need(all_bank_phases == 0, "per-bank refresh at 1X with a limit of 0");
    temp_target = 2;
    phase_traffic(PHASE_CYCLES / 2, T_RANDOM, T_ALL_HITS, 1000);
    report_phase("limit 0 at 4X");
    if (NUM_BANKS == 32) need(all_bank_phases > PHASE_CYCLES / 2 - 100, "all-bank refresh at 4X");
    else
      need(all_bank_phases == 0 && forced_precharges > 0, "forced REFpb at 4X with a limit of 0");

    // 16X under the fallback
    clear_marks();
    start_phase(1'b1, 4, 4, 1562, 20, 40);
    phase_traffic(PHASE_CYCLES / 4, T_RANDOM, T_STREAM, 1000);
    temp_target = 2;
    fallback = 1'b1;
    phase_traffic(PHASE_CYCLES / 2, T_RANDOM, T_ALL_HITS, 1000);
    fallback = 1'b0;
    temp_target = 0;
    phase_traffic(PHASE_CYCLES / 4, T_RANDOM, T_STREAM, 1000);
    report_phase("fallback 16X");
    need(all_bank_phases > PHASE_CYCLES / 2 - 100 && mode_switches >= 2, "all-bank refresh at 16X");
    need(paid_down > 0, "all-bank REFs paid down at 16X");

    // no drift: refreshes issued and owed follow NUM_BANKS per tREFI
    begin
      int  start_refreshes;
      int  start_balance;
      int  start_cycle;
      real due;
      real drift;
      clear_marks();
      start_phase(1'b1, 8, 8, 1562, 20, 40);
      phase_traffic(2000, T_RANDOM, T_RANDOM, 2000);
      start_refreshes = refresh_commands;
      start_balance = int'(status.owed) - int'(status.pulled_in);
      start_cycle = now;
      phase_traffic(PHASE_CYCLES * 2, T_RANDOM, T_IDLE, 1700);
      due = real'(now - start_cycle) * real'(NUM_BANKS) / 1562.0;
      drift = real'(refresh_commands - start_refreshes) + real'(int'(status.owed) - int'(status.pulled_in)
          - start_balance) - due;
      $display("tb_refresh: %0d REFpb and balance change over %0d cycles, %0.2f due, drift %0.2f",
               refresh_commands - start_refreshes, now - start_cycle, due, drift);
      if (drift > 1.5 || drift < -1.5) fail($sformatf("per-bank interval drifts by %0.2f", drift));
      need(all_bank_phases == 0, "per-bank refresh throughout");
    end

    // PER_BANK cleared in the cycle a REFpb is chosen, so that its grant arrives in all-bank
    // refresh, first with hits everywhere and no pull-in, then with pull-in
    clear_marks();
    refpb_drops = 0;
    late_refpb = 0;
    late_mid_round = 0;
    start_phase(1'b1, 8, 4, 1562, 20, 40);
    phase_traffic(3000, T_ALL_HITS, T_ALL_HITS, 1000);
    for (int k = 0; k < 24; k++) begin
      traffic = (k < 12) ? T_ALL_HITS : T_RANDOM;
      drop_on_refpb = 1'b1;
      for (int i = 0; i < 8000 && drop_on_refpb; i++) run_cycles(1);
      if (drop_on_refpb) fail("no REFpb chosen for the PER_BANK write");
      drop_on_refpb = 1'b0;
      run_cycles($urandom_range(100, 1500));
      cfg_refresh.per_bank = 1'b1;
      run_cycles($urandom_range(300, 2500));
    end
    report_phase("per-bank left on a REFpb");
    $display("tb_refresh: %0d PER_BANK writes on a REFpb, %0d late REFpb, %0d of them mid-round",
             refpb_drops, late_refpb, late_mid_round);
    need(refpb_drops == 24 && late_refpb == refpb_drops,
         "REFpb granted after per-bank refresh is left");
    need(late_mid_round > 0, "late REFpb in the middle of a round");

    // self-refresh keeps the counts and the round and raises no request
    for (int mode = 0; mode < 2; mode++) begin
      ref_status_t held;
      clear_marks();
      start_phase(mode[0], 6, 6, 1562, 20, 40);
      phase_traffic(7000, T_RANDOM, T_ALL_HITS, 1000);
      for (int k = 0; k < 3; k++) begin
        traffic = T_ALL_HITS;
        run_cycles($urandom_range(200, 900));
        self_refresh = 1'b1;
        run_cycles(2);
        held = status;
        for (int i = 0; i < 6000; i++) begin
          run_cycles(1);
          if (status.owed != held.owed || status.pulled_in != held.pulled_in)
            fail($sformatf("cycle %0d: balance moved in self-refresh", now));
        end
        self_refresh = 1'b0;
        phase_traffic(4000, T_RANDOM, T_IDLE, 1000);
      end
      report_phase((mode != 0) ? "per-bank self-refresh" : "all-bank self-refresh");
      need(retention_checks > 0, "retention checks across self-refresh");
    end

    // Parity recoveries in per-bank refresh at 4X stop refresh for longer than the slack of
    // POSTPONE_MAX 3, so the owed count passes the limit and is worked off afterwards.
    clear_marks();
    recovery_phase = 1'b1;
    start_phase(1'b1, 3, 8, 1562, 20, 40);
    temp_target = 2;
    phase_traffic(PHASE_CYCLES, T_RANDOM, T_STREAM, 1000);
    recovery_phase = 1'b0;
    run_cycles(200);
    report_phase("per-bank 4X with recoveries");
    $display("tb_refresh: %0d recoveries", recoveries);
    need(recoveries > 20, "recoveries");
    if (NUM_BANKS != 32)
      need(all_bank_phases == 0 && max_owed > 3, "owed count past the limit in a recovery");

    // An idle channel pulls in eight REFs with POSTPONE_MAX 1 and then enters power-down. The
    // limit is then the lowest reach, and nothing is owed when refresh turns urgent, so only
    // the urgency brings the channel out of power-down in time for retention. The idle count
    // runs during tRFC, as the power unit's does.
    clear_marks();
    pd_entries = 0;
    pd_urgent_exits = 0;
    start_phase(1'b0, 1, 8, 1562, 20, 40);
    phase_traffic(3000, T_IDLE, T_IDLE, 1000);
    need(max_ahead == 8, "eight REFs pulled in before power-down");
    pd_phase = 1'b1;
    phase_traffic(PHASE_CYCLES, T_IDLE, T_IDLE, 1000);
    if (in_pd) begin
      pd_idle_count = 0;
      while (in_pd) run_cycles(1);
    end
    pd_phase = 1'b0;
    report_phase("all-bank power-down");
    $display("tb_refresh: %0d power-down entries, %0d left for urgency alone", pd_entries,
             pd_urgent_exits);
    need(pd_entries > 10 && pd_urgent_exits > 10,
         "power-down left for an urgent refresh with nothing owed");

    $display("tb_refresh: temperature filter %0d changes, %0d glitches", filter_changes,
             filter_glitches);
    need(filter_changes >= 3 && filter_glitches > 10, "temperature filter");
    need(debt_checks > 0, "bank debts checked");
    if (errors != 0) $error("tb_refresh: FAILED with %0d errors", errors);
    else $display("tb_refresh: PASSED");
    $finish;
  end

endmodule
