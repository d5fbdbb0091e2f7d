// device power states
localparam int unsigned RACE_ACTIVE = 0;
localparam int unsigned RACE_POWER_DOWN = 1;
localparam int unsigned RACE_SELF_REFRESH = 2;

localparam longint RACE_TREFI = longint'(TIMING_DEFAULT.trefi);

// The reference count is a lower bound of the engine's. Its due instants come from a REF that
// a quiet channel issued, which follows the real one by the issue latency, and its hold in
// self-refresh starts this many cycles before SRE and ends as many after SRX.
localparam longint RACE_HOLD_MARGIN = 4;

// early REF allowance
localparam longint RACE_EARLY = 24;

// power-down wake allowance beyond tPD
localparam longint RACE_PD_WAKE = 16;

// owed refresh slack
localparam longint RACE_LATE_SLACK = 32;

// quiet time before an anchoring REF
localparam longint RACE_ANCHOR_QUIET = 200;

// read stream
localparam int unsigned RACE_STREAM_READS = 60;
localparam int unsigned RACE_STREAM_GAP = 4;
localparam longint RACE_STREAM_SPAN = longint'((RACE_STREAM_READS - 1) * RACE_STREAM_GAP);
localparam longint RACE_ENABLE_DELAY = 40;
localparam logic [AXI_ID_W-1:0] RACE_LAST_ID = 16'h7ff0;
localparam logic [AXI_ID_W-1:0] RACE_STREAM_ID = 16'h7f00;

// required sweep window
localparam int RACE_COVER_BEFORE = 16;
localparam int RACE_COVER_AFTER = 8;

bit race_checking = 1'b0;
int unsigned race_limit = 8;
longint race_late_bound = 0;

int unsigned race_state[NUM_PC];
bit race_valid[NUM_PC];
bit race_anchor_wanted[NUM_PC];
longint race_accrued[NUM_PC];
longint race_next_due[NUM_PC];
longint race_due_cycle[NUM_PC];
longint race_owed[NUM_PC];
longint race_owed_max[NUM_PC];
longint race_hold_tail[NUM_PC];
longint race_last_ref[NUM_PC];
longint race_last_srx[NUM_PC];
longint race_last_column[NUM_PC];
longint race_pd_owed_run[NUM_PC];
longint race_owed_run[NUM_PC];
longint race_pd_owed_longest[NUM_PC];
longint race_owed_longest[NUM_PC];
bit race_over_reported[NUM_PC];

int unsigned race_bank[NUM_PC];
int unsigned race_row[NUM_PC];

// sweep outcomes
int race_reached[2][NUM_PC][int];
int race_refresh_first[2][NUM_PC];

initial begin
  for (int pc = 0; pc < NUM_PC; pc++) begin
    race_state[pc] = RACE_ACTIVE;
    race_valid[pc] = 1'b0;
    race_anchor_wanted[pc] = 1'b0;
    race_accrued[pc] = 0;
    race_next_due[pc] = 0;
    race_due_cycle[pc] = 0;
    race_owed[pc] = 0;
    race_owed_max[pc] = 0;
    race_hold_tail[pc] = 0;
    race_last_ref[pc] = -1000000;
    race_last_srx[pc] = -1000000;
    race_last_column[pc] = -1000000;
    race_pd_owed_run[pc] = 0;
    race_owed_run[pc] = 0;
    race_pd_owed_longest[pc] = 0;
    race_owed_longest[pc] = 0;
    race_over_reported[pc] = 1'b0;
  end
end

// undo a due counted inside the hold margin
function automatic void race_hold_start(int unsigned pc);
  if (!race_valid[pc]) return;
  if (race_owed[pc] > 0 && cycle - race_due_cycle[pc] < RACE_HOLD_MARGIN) begin
    race_owed[pc]--;
    race_next_due[pc] -= RACE_TREFI;
  end
  race_accrued[pc] -= RACE_HOLD_MARGIN;
endfunction

function automatic void race_refresh(int unsigned pc);
  bit anchor;
  if (race_checking && race_state[pc] != RACE_ACTIVE) begin
    test_fail($sformatf(
              "ref_race: pc%0d REF at cycle %0d in %s",
              pc,
              cycle,
              race_state[pc] == RACE_POWER_DOWN ? "power-down" : "self-refresh"
              ));
  end
  anchor = race_anchor_wanted[pc] && race_state[pc] == RACE_ACTIVE &&
      cycle - race_last_ref[pc] >= RACE_TREFI / 2 &&
      cycle - race_last_srx[pc] >= longint'(TIMING_DEFAULT.txs) + RACE_ANCHOR_QUIET &&
      cycle - power_last_request >= RACE_ANCHOR_QUIET && u_sb.outstanding() == 0 &&
      cycle - race_last_column[0] >= RACE_ANCHOR_QUIET &&
      cycle - race_last_column[1] >= RACE_ANCHOR_QUIET &&
      (!race_valid[pc] || race_owed[pc] <= 1);

  // with PULLIN_MAX 0 every REF pays for a due instant that has passed
  if (race_valid[pc]) begin
    if (race_owed[pc] > 0) begin
      race_owed[pc]--;
    end else begin
      if (race_checking && race_next_due[pc] - race_accrued[pc] > RACE_EARLY) begin
        test_fail($sformatf(
                  "ref_race: pc%0d REF at cycle %0d with nothing owed, %0d cycles before the due instant, PULLIN_MAX 0",
                  pc,
                  cycle,
                  race_next_due[pc] - race_accrued[pc]
                  ));
      end
      race_next_due[pc] += RACE_TREFI;
    end
  end

  if (anchor) begin
    race_valid[pc] = 1'b1;
    race_anchor_wanted[pc] = 1'b0;
    race_accrued[pc] = 0;
    race_next_due[pc] = RACE_TREFI;
    race_due_cycle[pc] = cycle;
    race_owed[pc] = 0;
    race_owed_run[pc] = 0;
  end
  race_last_ref[pc] = cycle;
endfunction

function automatic void race_check(int unsigned pc, bit held);
  if (race_owed[pc] > race_owed_max[pc]) race_owed_max[pc] = race_owed[pc];
  if (!race_checking) begin
    race_pd_owed_run[pc] = 0;
    race_owed_run[pc] = 0;
    return;
  end

  if (race_owed[pc] > longint'(race_limit)) begin
    if (!race_over_reported[pc]) begin
      test_fail($sformatf(
                "ref_race: pc%0d owes %0d refreshes at cycle %0d, POSTPONE_MAX %0d",
                pc,
                race_owed[pc],
                cycle,
                race_limit
                ));
    end
    race_over_reported[pc] = 1'b1;
  end else begin
    race_over_reported[pc] = 1'b0;
  end

  if (race_state[pc] == RACE_POWER_DOWN && race_owed[pc] > 0) begin
    race_pd_owed_run[pc]++;
    if (race_pd_owed_run[pc] > race_pd_owed_longest[pc])
      race_pd_owed_longest[pc] = race_pd_owed_run[pc];
    if (race_pd_owed_run[pc] == longint'(TIMING_DEFAULT.tpd) + RACE_PD_WAKE + 1) begin
      test_fail($sformatf(
                "ref_race: pc%0d in power-down with a refresh owed for %0d cycles at cycle %0d",
                pc,
                race_pd_owed_run[pc],
                cycle
                ));
    end
  end else begin
    race_pd_owed_run[pc] = 0;
  end

  if (race_owed[pc] == 0) begin
    race_owed_run[pc] = 0;
  end else if (!held) begin
    race_owed_run[pc]++;
    if (race_owed_run[pc] > race_owed_longest[pc]) race_owed_longest[pc] = race_owed_run[pc];
    if (race_owed_run[pc] == race_late_bound + 1) begin
      test_fail($sformatf(
                "ref_race: pc%0d refresh owed for %0d cycles outside self-refresh at cycle %0d",
                pc,
                race_owed_run[pc],
                cycle
                ));
    end
  end
endfunction

function automatic void race_step(int unsigned pc, row_op_e op);
  bit held;
  case (op)
    ROW_PDE: if (race_state[pc] == RACE_ACTIVE) race_state[pc] = RACE_POWER_DOWN;
    ROW_PDX: if (race_state[pc] == RACE_POWER_DOWN) race_state[pc] = RACE_ACTIVE;
    ROW_SRE: begin
      if (race_state[pc] == RACE_ACTIVE) begin
        race_state[pc] = RACE_SELF_REFRESH;
        race_hold_start(pc);
      end
    end
    ROW_SRX: begin
      if (race_state[pc] == RACE_SELF_REFRESH) begin
        race_state[pc] = RACE_ACTIVE;
        race_hold_tail[pc] = RACE_HOLD_MARGIN;
        race_last_srx[pc] = cycle;
      end
    end
    ROW_REF, ROW_REFPB: race_refresh(pc);
    default: ;
  endcase

  // no accrual in self-refresh
  held = race_state[pc] == RACE_SELF_REFRESH || race_hold_tail[pc] != 0;
  if (race_state[pc] != RACE_SELF_REFRESH && race_hold_tail[pc] != 0) race_hold_tail[pc]--;
  if (race_valid[pc] && !held) begin
    race_accrued[pc]++;
    if (race_accrued[pc] >= race_next_due[pc]) begin
      race_owed[pc]++;
      race_next_due[pc] += RACE_TREFI;
      race_due_cycle[pc] = cycle;
    end
  end
  if (race_valid[pc]) race_check(pc, held);
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_col_cmd[pc].op != COL_NOP) race_last_column[pc] = cycle;
      race_step(pc, phy_row_cmd[pc].op);
    end
  end
end

// next reference due cycle
function automatic longint race_due_at(int unsigned pc);
  return cycle + race_next_due[pc] - race_accrued[pc];
endfunction

task automatic race_anchor(string what);
  longint start;
  for (int pc = 0; pc < NUM_PC; pc++) race_anchor_wanted[pc] = 1'b1;
  start = cycle;
  while ((race_anchor_wanted[0] || race_anchor_wanted[1]) && cycle - start < 4 * RACE_TREFI) begin
    @(posedge clk);
  end
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (race_anchor_wanted[pc]) begin
      test_fail(
          $sformatf(
          "ref_race %s: no REF of a quiet channel on pc%0d in %0d cycles", what, pc, 4 * RACE_TREFI
          ));
      race_anchor_wanted[pc] = 1'b0;
    end
  end
endtask

// read stream ending at last_push
task automatic race_stream(int unsigned pc, longint last_push, bit self_refresh,
                           output longint ar_at);
  longint start;
  if (cycle > last_push - RACE_STREAM_SPAN) begin
    test_fail($sformatf(
              "ref_race: stream on pc%0d due to start at cycle %0d, now %0d",
              pc,
              last_push - RACE_STREAM_SPAN,
              cycle
              ));
  end
  while (cycle < last_push - RACE_STREAM_SPAN) @(posedge clk);
  fork
    for (int i = 0; i < int'(RACE_STREAM_READS); i++) begin
      read_line(i == int'(RACE_STREAM_READS) - 1 ? RACE_LAST_ID : RACE_STREAM_ID + AXI_ID_W'(i % 8),
                line_addr(pc, race_bank[pc], race_row[pc], i % DATA_SLOTS));
      if (i != int'(RACE_STREAM_READS) - 1) wait_cycles(RACE_STREAM_GAP);
    end
    // SR_ENABLE is set while the stream keeps the idle count at zero, so the entry follows the
    // stream's last read
    if (self_refresh) begin
      wait_cycles(RACE_ENABLE_DELAY);
      reg_write(REG_PWR_CTRL, 32'h2);
    end
  join
  ar_at = -1;
  start = cycle;
  while (ar_at < 0 && cycle - start < 2000) begin
    @(posedge clk);
    if (arvalid && arready && arid == RACE_LAST_ID) ar_at = cycle;
  end
  if (ar_at < 0) test_fail($sformatf("ref_race: last read of the stream on pc%0d not taken", pc));
endtask

// entry on both lanes
task automatic race_wait_entry(bit self_refresh, longint after, longint bound, string what,
                               output longint entry);
  bit entered;
  entered = 1'b0;
  while (!entered && cycle - after < bound) begin
    @(posedge clk);
    entered = 1'b1;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if ((self_refresh ? last_sre[pc] : last_pde[pc]) <= after) entered = 1'b0;
    end
  end
  entry = -1;
  if (!entered) begin
    test_fail($sformatf(
              "ref_race %s: no %s on both lanes within %0d cycles of cycle %0d",
              what,
              self_refresh ? "SRE" : "PDE",
              bound,
              after
              ));
    return;
  end
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if ((self_refresh ? last_sre[pc] : last_pde[pc]) > entry)
      entry = self_refresh ? last_sre[pc] : last_pde[pc];
  end
endtask

task automatic race_wait_active(string what);
  longint start;
  start = cycle;
  while ((race_state[0] != RACE_ACTIVE || race_state[1] != RACE_ACTIVE) && cycle - start < 2000) begin
    @(posedge clk);
  end
  if (race_state[0] != RACE_ACTIVE || race_state[1] != RACE_ACTIVE) begin
    test_fail($sformatf("ref_race %s: a lane still in a low-power state 2000 cycles on", what));
  end
endtask

task automatic race_read_owed(int unsigned pc, output int unsigned owed);
  logic [31:0] status;
  reg_read(ref_stat(pc, 0), status);
  owed = int'(status[4:0]);
  if (status[12:8] != 0) begin
    test_fail($sformatf(
              "ref_race: pc%0d REF_STAT0.PULLED_IN reads %0d with PULLIN_MAX 0", pc, status[12:8]));
  end
  if (owed > race_limit) begin
    test_fail($sformatf(
              "ref_race: pc%0d REF_STAT0.OWED reads %0d, POSTPONE_MAX %0d", pc, owed, race_limit));
  end
endtask

// entry lead, measured away from any due instant
task automatic race_calibrate(bit self_refresh, int unsigned pc, output longint lead,
                              output longint push_delay);
  longint last_push;
  longint ar_at;
  longint entry;
  last_push = race_due_at(pc) + 200 + RACE_STREAM_SPAN;
  if (last_push - RACE_STREAM_SPAN < cycle + 20) last_push += RACE_TREFI;
  race_stream(pc, last_push, self_refresh, ar_at);
  race_wait_entry(self_refresh, last_push, 1000, "calibration", entry);
  lead = entry - ar_at;
  push_delay = ar_at - last_push;
  $display("ref_race: %s on pc%0d reads, entry %0d cycles after the last AR",
           self_refresh ? "SR" : "PD", pc, lead);
  if (self_refresh) begin
    wait_cycles(100);
    reg_write(REG_PWR_CTRL, 32'h0);
    race_wait_active("calibration");
    race_anchor("calibration");
  end
endtask

task automatic race_point(bit self_refresh, int unsigned pc, int offset, longint lead,
                          longint push_delay, output longint ar_at);
  longint due;
  longint last_push;
  longint entry;
  longint refs[NUM_PC];
  longint entries[NUM_PC];
  int unsigned owed;
  int reached;
  string what;
  due = race_due_at(pc);
  last_push = due + longint'(offset) - lead - push_delay;
  while (last_push - RACE_STREAM_SPAN < cycle + 20) begin
    due += RACE_TREFI;
    last_push += RACE_TREFI;
  end
  what = $sformatf("%s pc%0d offset %0d", self_refresh ? "SR" : "PD", pc, offset);
  race_stream(pc, last_push, self_refresh, ar_at);
  race_wait_entry(self_refresh, ar_at,
                  lead + longint'(TIMING_DEFAULT.trfc + TIMING_DEFAULT.trp + TIMING_DEFAULT.tras +
                                  TIMING_DEFAULT.txp) + 64,
                  what, entry);
  reached = int'(ar_at + lead - due);
  if (!race_reached[self_refresh][pc].exists(reached)) race_reached[self_refresh][pc][reached] = 0;
  race_reached[self_refresh][pc][reached]++;
  for (int lane = 0; lane < NUM_PC; lane++) begin
    refs[lane] = race_last_ref[lane] - due;
    entries[lane] = (self_refresh ? last_sre[lane] : last_pde[lane]) - due;
  end
  if (entry >= 0 && race_last_ref[pc] < entry && race_last_ref[pc] >= due - RACE_EARLY)
    race_refresh_first[self_refresh][pc]++;
  $display(
      "ref_race: %s reached %0d, entry at %0d and %0d, last REF at %0d and %0d, from the due instant",
      what, reached, entries[0], entries[1], refs[0], refs[1]);

  if (!self_refresh) begin
    // power-down with nothing owed
    while (cycle < due + 400) @(posedge clk);
    if (race_state[0] == RACE_POWER_DOWN && race_state[1] == RACE_POWER_DOWN) begin
      expect_power_state(2'd1, what);
      for (int lane = 0; lane < NUM_PC; lane++) begin
        race_read_owed(lane, owed);
        if (owed != 0)
          test_fail($sformatf(
                    "ref_race %s: pc%0d REF_STAT0.OWED %0d in power-down", what, lane, owed));
      end
    end else begin
      test_fail($sformatf("ref_race %s: channel not in power-down 400 cycles after the due", what));
    end
  end else begin
    // the count holds in self-refresh
    wait_cycles(100);
    if (race_state[0] == RACE_SELF_REFRESH && race_state[1] == RACE_SELF_REFRESH) begin
      expect_power_state(2'd2, what);
      for (int lane = 0; lane < NUM_PC; lane++) begin
        race_read_owed(lane, owed);
        if (longint'(owed) < race_owed[lane]) begin
          test_fail($sformatf(
                    "ref_race %s: pc%0d REF_STAT0.OWED %0d in self-refresh, at least %0d are owed",
                    what,
                    lane,
                    owed,
                    race_owed[lane]
                    ));
        end
      end
    end else begin
      test_fail($sformatf(
                "ref_race %s: channel not in self-refresh 100 cycles after the entry", what));
    end
    reg_write(REG_PWR_CTRL, 32'h0);
    race_wait_active(what);
    race_anchor(what);
  end
endtask

task automatic race_sweep(bit self_refresh, int first, int last, int lane, int unsigned pd_idle,
                          int unsigned sr_idle);
  longint lead[NUM_PC];
  longint push_delay[NUM_PC];
  longint ar_at;
  longint lead_max;

  // due grid, then entry leads
  reg_write(REG_PWR_CTRL, 32'h0);
  race_wait_active("setup");
  race_anchor("setup");
  race_late_bound = RACE_TREFI / 4;
  race_checking   = 1'b1;
  if (!self_refresh) power_setup(1'b1, 1'b0, pd_idle, sr_idle);
  lead_max = 0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (lane >= 0 && pc != lane) continue;
    race_calibrate(self_refresh, pc, lead[pc], push_delay[pc]);
    if (lead[pc] > lead_max) lead_max = lead[pc];
  end
  // A lane that owes at a self-refresh entry waits for the entry's PREA, which the other lane's
  // REF can hold for tRFC, and then for tXS after SRX.
  race_late_bound = lead_max + longint'(TIMING_DEFAULT.trp) + RACE_LATE_SLACK +
      (self_refresh ? longint'(TIMING_DEFAULT.trfc + TIMING_DEFAULT.txs) :
       longint'(TIMING_DEFAULT.tras + TIMING_DEFAULT.tpd + TIMING_DEFAULT.txp));
  race_checking = 1'b1;

  for (int pc = 0; pc < NUM_PC; pc++) begin
    if (lane >= 0 && pc != lane) continue;
    for (int offset = first; offset <= last; offset++) begin
      race_point(self_refresh, pc, offset, lead[pc], push_delay[pc], ar_at);
    end
  end

  reg_write(REG_PWR_CTRL, 32'h0);
  race_wait_active("sweep end");
endtask

// power entry swept across a due refresh
task automatic test_power_ref_race();
  int unsigned postpone;
  int unsigned pd_idle;
  int unsigned sr_idle;
  int first;
  int last;
  string kinds;
  int lane;
  int unsigned owed;
  if (!$value$plusargs("POSTPONE=%d", postpone)) postpone = 8;
  if (!$value$plusargs("PD_IDLE=%d", pd_idle)) pd_idle = 4;
  if (!$value$plusargs("SR_IDLE=%d", sr_idle)) sr_idle = 32;
  if (!$value$plusargs("FIRST=%d", first)) first = -RACE_COVER_BEFORE;
  if (!$value$plusargs("LAST=%d", last)) last = 16;
  if (!$value$plusargs("KINDS=%s", kinds)) kinds = "both";
  if (!$value$plusargs("LANE=%d", lane)) lane = -1;
  $display(
      "ref_race: POSTPONE_MAX %0d, PWR_PD_IDLE %0d, PWR_SR_IDLE %0d, offsets %0d to %0d, %s, lane %0d",
      postpone, pd_idle, sr_idle, first, last, kinds, lane);
  race_limit = postpone;

  // all-bank refresh without pull-in
  set_device_scale(256);
  set_device_postpone(postpone);
  reg_write(REG_REF_CTRL, {12'b0, 4'd0, 4'b0, 4'(postpone), 8'b0});
  reg_expect(REG_REF_CTRL, {12'b0, 4'd0, 4'b0, 4'(postpone), 8'b0}, "REF_CTRL");
  power_setup(1'b0, 1'b0, pd_idle, sr_idle);
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);

  // data for the read-back
  for (int pc = 0; pc < NUM_PC; pc++) begin
    race_bank[pc] = $urandom_range(NUM_BANKS - 1);
    race_row[pc]  = $urandom_range((1 << ROW_BITS) - 1);
    for (int slot = 0; slot < int'(DATA_SLOTS); slot++) begin
      replay_lines.push_back(line_addr(pc, race_bank[pc], race_row[pc], slot));
      write_line(random_id(8), line_addr(pc, race_bank[pc], race_row[pc], slot));
    end
  end
  replay_traffic(80, 4, 60);
  wait_idle();

  if (kinds != "sr") race_sweep(1'b0, first, last, lane, pd_idle, sr_idle);
  if (kinds != "pd") race_sweep(1'b1, first, last, lane, pd_idle, sr_idle);

  // back in normal operation
  wait_cycles(RACE_TREFI + 200);
  expect_power_state(2'd0, "ref_race end");
  for (int pc = 0; pc < NUM_PC; pc++) begin
    race_read_owed(pc, owed);
    $display(
        "ref_race: pc%0d at most %0d owed, %0d cycles owed in power-down, %0d owed outside self-refresh, bound %0d, OWED %0d at the end",
        pc, race_owed_max[pc], race_pd_owed_longest[pc], race_owed_longest[pc], race_late_bound,
        owed);
  end
  race_checking = 1'b0;
  read_back_pages();

  // window coverage
  for (int kind = 0; kind < 2; kind++) begin
    if ((kind == 0 && kinds == "sr") || (kind == 1 && kinds == "pd")) continue;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (lane >= 0 && pc != lane) continue;
      $display("ref_race: %s pc%0d, the due REF before the entry at %0d points",
               kind ? "SR" : "PD", pc, race_refresh_first[kind][pc]);
      for (int offset = -RACE_COVER_BEFORE; offset <= RACE_COVER_AFTER; offset++) begin
        if (!race_reached[kind][pc].exists(offset)) begin
          test_fail(
              $sformatf(
              "ref_race: %s sweep on pc%0d never reached offset %0d", kind ? "SR" : "PD", pc, offset
              ));
        end
      end
    end
  end
endtask
