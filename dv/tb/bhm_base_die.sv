`include "bhm_assert.svh"

module bhm_base_die
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned PC        = 0
) (
    input  logic       clk_i,
    output logic [3:0] sb_data_o,
    output logic       sb_strobe_o
);

  localparam int unsigned FRAME_CYCLES = SB_NIBBLES;
  localparam longint BUCKET = 256;
  localparam logic [3:0] SYNC = 4'b1010;
  localparam logic [3:0] TYPE_WEAK = 4'b0001;
  localparam int unsigned WINDOW_DEFAULT = 25000;

  `BHM_ASSERT_INIT(PcLegal, PC < NUM_PC)

  typedef struct {
    weak_row_t row;
    bit        forced;
    bit        bad_type;
  } frame_t;

  // method from MR15 and the planning inputs
  ret_mode_e method = RET_NONE;
  int unsigned window = WINDOW_DEFAULT;
  int unsigned guard_rate = 1;
  int unsigned idle_max = 0;
  bit self_refresh = 1'b0;

  // the refresh mode last seen and the bucket of age last served in message mode; the row ages,
  // the sweep's counters and the allowance are read from the store of the device model around
  // the base die
  bit per_bank_seen = 1'b0;
  longint served_bucket = -1;

  // weak rows by bank and by the age at which they next need service, keyed age / BUCKET
  weak_row_t calendar[NUM_BANKS][longint][$];
  longint last_frame[weak_row_t];

  // transmitter
  frame_t queue[$];
  frame_t forced[$];
  logic [47:0] shift = '0;
  int nibble = -1;
  int gap_left = 0;
  int gap_at = -1;
  bit gap_cut = 1'b0;
  longint next_start = 0;
  longint now = 0;
  logic [7:0] sequence_number = '0;

  // injectors, each armed for the next frames
  int unsigned crc_armed = 0;
  int unsigned drop_armed = 0;
  int unsigned gap_armed = 0;

  // rows whose frames were lost, collected by the device model
  weak_row_t lost[$];

  // counts
  int unsigned frames_sent = 0;
  int unsigned frames_bad = 0;
  int unsigned frames_dropped = 0;
  int unsigned frames_stray = 0;
  int unsigned frames_discarded = 0;
  int unsigned rows_appended = 0;

  initial begin
    sb_data_o   = '0;
    sb_strobe_o = 1'b0;
  end

  function automatic logic [7:0] crc8(logic [39:0] bits);
    logic [7:0] crc;
    logic       feedback;
    crc = '0;
    for (int i = 39; i >= 0; i--) begin
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  function automatic logic [47:0] encode(weak_row_t row, logic [7:0] number, bit bad_type);
    logic [39:0] body;
    body = {SYNC, bad_type ? 4'b0110 : TYPE_WEAK, number, 5'(row.bank), 3'b000, 16'(row.row)};
    return {body, crc8(body)};
  endfunction

  // calendar
  function automatic longint bucket_of(longint need_age);
    return need_age < 0 ? 0 : need_age / BUCKET;
  endfunction

  function automatic void schedule(weak_row_t row, longint need_age);
    calendar[int'(row.bank)][bucket_of(need_age)].push_back(row);
  endfunction

  // Every row of the banks whose need falls at or before horizon, removed from the calendar.
  // Each bank's calendar is walked from its first key, and next() is given only keys that are
  // present, because Verilator's next() finds nothing after an index that is not in the array.
  function automatic void take_rows(int unsigned first_bank, int unsigned last_bank,
                                    longint horizon, ref weak_row_t rows[$]);
    longint stop;
    longint bucket;
    bit     more;
    longint found  [$];
    stop = bucket_of(horizon);
    for (int unsigned bank = first_bank; bank <= last_bank; bank++) begin
      found.delete();
      more = calendar[bank].first(bucket);
      while (more && bucket <= stop) begin
        found.push_back(bucket);
        more = calendar[bank].next(bucket);
      end
      foreach (found[i]) begin
        rows = {rows, calendar[bank][found[i]]};
        calendar[bank].delete(found[i]);
      end
    end
  endfunction

  // the rows that the device serves at a REF or REFpb of those banks; in message mode the base
  // die announces rows as they come due, whatever the refresh commands, so none are given
  function automatic void take_due(int unsigned first_bank, int unsigned last_bank, longint horizon,
                                   ref weak_row_t rows[$]);
    per_bank_seen = first_bank == last_bank;
    if (method == RET_MSG) return;
    take_rows(first_bank, last_bank, horizon, rows);
  endfunction

  // The sweep is one of a weak row's four refreshes in a nominal retention. The controller
  // leaves no row unrefreshed for longer than the nominal retention plus the allowance, and
  // postpones a sweep refresh by no more than the allowance, by which every row may exceed its
  // retention. The row's next sweep refresh is therefore due at the earlier of its last one plus
  // the nominal retention and one interval per counter position up to the row's, one more in
  // per-bank mode, where the bank's place in the round is not known. The row needs no frame
  // when that refresh is due by the time it reaches its retention.
  function automatic bit sweep_serves(weak_row_t row, longint age);
    int unsigned bank;
    int unsigned ahead;
    longint      restored;
    longint      due;
    longint      by_counter;
    bank = int'(row.bank);
    ahead = ((int'(row.row) >> u_store.group_shift) + u_store.positions -
             u_store.refresh_pointer[bank]) % u_store.positions;
    restored = age - u_store.row_age(bank, int'(row.row), age);
    due = u_store.visit[u_store.group_index(bank, int'(row.row))] + u_store.nominal_limit;
    by_counter = age + longint'(ahead + 1 + (per_bank_seen ? 1 : 0)) *
        longint'(u_store.refresh_interval);
    if (by_counter < due) due = by_counter;
    return due <= restored + u_store.weak_limit;
  endfunction

  // message mode, once per bucket of age: every weak row that has come due is announced unless
  // the sweep serves it in time or its frame is still unserved; the others are looked at again
  // when they come due, at the lead of the highest rate in case the temperature rises
  function automatic void serve_messages(longint age, int unsigned rate);
    weak_row_t rows     [$];
    weak_row_t row;
    longint    restored;
    longint    need;
    longint    worst;
    longint    lead;
    take_rows(0, NUM_BANKS - 1, age, rows);

    // the calendar yields rows bank by bank; rows that come due together, as the weak rows of a
    // counter position do after its sweep refresh, are announced in random order instead
    rows.shuffle();
    worst = u_store.weak_limit - lead_age(4, u_store.refresh_interval, 1'b1);
    lead  = lead_age(rate, u_store.refresh_interval, 1'b1);
    foreach (rows[i]) begin
      row = rows[i];
      restored = age - u_store.row_age(int'(row.bank), int'(row.row), age);
      need = restored + u_store.weak_limit - lead;
      if (need > age) begin
        schedule(row, restored + worst > age ? restored + worst : need);
      end else if (sweep_serves(row, age)) begin
        schedule(row, age + 4 * BUCKET);
      end else begin
        // a row already announced and not yet restored is not announced again
        if (!(last_frame.exists(row) && last_frame[row] >= restored)) begin
          send(row);
          last_frame[row] = age;
        end
        schedule(row, age + 4 * BUCKET);
      end
    end
  endfunction

  function automatic void forget_rows();
    foreach (calendar[bank]) calendar[bank].delete();
    last_frame.delete();
  endfunction

  function automatic int unsigned queued();
    return queue.size() + forced.size() + (nibble >= 0 ? 1 : 0);
  endfunction

  // cycles from a decision to the frame's arrival, with the frames already queued ahead
  function automatic longint margin();
    return longint'(FRAME_CYCLES + idle_max) * longint'(queued() + 2) + 16;
  endfunction

  // Age short of its retention at which a row is announced or served, for the method in
  // effect. In busy mode the next REF or REFpb of the row's bank follows within one interval,
  // and a row left over waits for the one after. In message mode rows are looked at once per
  // bucket of age, and a frame's row is restored at most a bucket, the transit and the window
  // after it comes due. The allowance by which a row may exceed its retention covers that delay,
  // so a frame is sent when the row reaches its retention, and earlier only by what the
  // allowance does not cover. A weak row is then announced once per weak retention from the
  // sweep refresh that restored it, three times in a nominal retention (Device rules; Retention,
  // Deadlines).
  function automatic longint lead_age(int unsigned rate, int unsigned trefi, bit message);
    int unsigned plan_rate;
    longint      late;
    plan_rate = rate > guard_rate ? rate : guard_rate;
    if (!message) return 2 * longint'(trefi) + longint'(plan_rate) * margin();
    late = BUCKET + longint'(plan_rate) * (margin() + longint'(window));
    return late > u_store.allowance() ? late - u_store.allowance() : 0;
  endfunction

  function automatic void send(weak_row_t row);
    frame_t frame;
    frame.row = row;
    frame.forced = 1'b0;
    frame.bad_type = 1'b0;
    queue.push_back(frame);
  endfunction

  // a frame sent whatever the method and power state
  function automatic void send_forced(weak_row_t row, bit bad_type);
    frame_t frame;
    frame.row = row;
    frame.forced = 1'b1;
    frame.bad_type = bad_type;
    forced.push_back(frame);
  endfunction

  // frames not started are withdrawn when the method leaves message mode
  function automatic void set_method(ret_mode_e mode, ref weak_row_t withdrawn[$]);
    if (mode != RET_MSG) begin
      foreach (queue[i]) begin
        withdrawn.push_back(queue[i].row);
        last_frame.delete(queue[i].row);
      end
      queue.delete();
    end
    method = mode;
  endfunction

  function automatic bit may_start(bit forced_frame);
    if (now < next_start) return 1'b0;
    if (forced_frame) return 1'b1;
    return method == RET_MSG && !self_refresh;
  endfunction

  function automatic void start_frame();
    frame_t frame;
    bit     dropped;
    if (forced.size() != 0 && may_start(1'b1)) frame = forced.pop_front();
    else if (queue.size() != 0 && may_start(1'b0)) frame = queue.pop_front();
    else return;

    // a dropped frame still takes its sequence number, so the receiver sees a gap
    dropped = drop_armed != 0;
    shift   = encode(frame.row, sequence_number, frame.bad_type);
    sequence_number++;
    if (dropped) begin
      drop_armed--;
      frames_dropped++;
      lost.push_back(frame.row);
      $display("dev pc%0d: base die drops the frame of bank %0d row %0d at cycle %0d", PC,
               frame.row.bank, frame.row.row, now);
      return;
    end
    if (crc_armed != 0) begin
      crc_armed--;
      shift[0] = ~shift[0];
      frames_bad++;
      lost.push_back(frame.row);
      $display("dev pc%0d: base die corrupts the CRC of bank %0d row %0d at cycle %0d", PC,
               frame.row.bank, frame.row.row, now);
    end
    gap_at = -1;
    if (gap_armed != 0) begin
      gap_at   = 5;
      gap_left = int'(gap_armed);

      // past four cycles the receiver has dropped the frame, so its tail is not sent
      gap_cut  = gap_armed > 4;
      if (gap_armed > 4) begin
        frames_discarded++;
        lost.push_back(frame.row);
      end
      $display(
          "dev pc%0d: base die holds the strobe for %0d cycles in the frame of bank %0d row %0d",
          PC, gap_armed, frame.row.bank, frame.row.row);
      gap_armed = 0;
    end
    if (frame.forced) frames_stray++;
    frames_sent++;
    nibble = 0;
    next_start = now + FRAME_CYCLES + (gap_at >= 0 ? gap_left : 0) + $urandom_range(idle_max);
  endfunction

  // message mode, with the age and temperature rate of the device model around the base die
  always @(posedge clk_i) begin
    if (method == RET_MSG && !self_refresh && bhm_dev_model.age / BUCKET != served_bucket) begin
      served_bucket = bhm_dev_model.age / BUCKET;
      serve_messages(bhm_dev_model.age, bhm_dev_model.temp_rate);
    end
  end

  always @(posedge clk_i) begin
    if (nibble < 0) start_frame();
    if (nibble >= 0 && nibble == gap_at && gap_left > 0) begin
      gap_left--;
      sb_strobe_o <= 1'b0;
      sb_data_o   <= 4'($urandom());
      if (gap_left == 0 && gap_cut) nibble = -1;
    end else if (nibble >= 0) begin
      sb_strobe_o <= 1'b1;
      sb_data_o   <= shift[47-4*nibble-:4];
      nibble = nibble == FRAME_CYCLES - 1 ? -1 : nibble + 1;
    end else begin
      sb_strobe_o <= 1'b0;
      sb_data_o   <= '0;
    end
    now++;
  end

  `BHM_ASSERT_KNOWN(SidebandKnown, {sb_strobe_o, sb_data_o}, clk_i, 1'b1)

endmodule
