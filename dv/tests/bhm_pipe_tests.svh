// reset timing set as the register map gives it, in cycles
localparam cfg_timing_t PIPE_RESET_TIMING = '{
    trcd: 8'd12,
    trp: 8'd8,
    tras: 8'd17,
    trc: 8'd24,
    trrd_l: 8'd4,
    trrd_s: 8'd4,
    tfaw: 8'd20,
    twtr: 8'd4,
    twr: 8'd8,
    trtp: 8'd3,
    tccd_l: 8'd1,
    tccd_s: 8'd1,
    trtw: 8'd7,
    rl: 8'd8,
    wl: 8'd3,
    tmrd: 8'd4,
    trfc: 10'd72,
    trfcpb: 10'd36,
    trefi: 16'd1562,
    txp: 8'd3,
    txs: 10'd76,
    tpd: 8'd2,
    tcksre: 8'd2
};

localparam logic [31:0] PIPE_PAGE_RESET = 32'h8100_0008;
localparam logic [31:0] PIPE_PAGE_NO_AUTO = 32'h0100_0008;
localparam logic [31:0] PIPE_WM_RESET = 32'h0008_0818;
localparam logic [31:0] PIPE_WM_EAGER = 32'h0001_0001;
localparam logic [31:0] PIPE_WM_HOLD = 32'h0008_3c3e;
localparam longint PIPE_NEVER = -(longint'(1) << 40);
localparam int unsigned PIPE_GROUPS = NUM_BANKS / BANKS_PER_GROUP;

// pin records of both lanes
typedef struct {
  longint                 cycle;
  row_cmd_t               row;
  col_cmd_t               col;
  logic [BURST_W-1:0]     data;
  logic [BURST_BYTES-1:0] enables;
} pipe_pin_t;

bit pipe_recording = 1'b0;
pipe_pin_t pipe_pins[NUM_PC][$];
longint pipe_clears[NUM_PC][$];

always @(posedge clk) begin
  if (pipe_recording && rst_n) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_row_cmd[pc].op != ROW_NOP || phy_col_cmd[pc].op != COL_NOP) begin
        pipe_pins[pc].push_back('{cycle, phy_row_cmd[pc], phy_col_cmd[pc], phy_wdata[pc],
                                phy_wben[pc]});
      end
      if (phy_par_clear[pc]) pipe_clears[pc].push_back(cycle);
    end
  end
end

// same commands, data and enables, parity left out
function automatic bit pipe_same_records(pipe_pin_t first, pipe_pin_t second);
  return first.row.op == second.row.op && first.row.bank == second.row.bank &&
      first.row.row == second.row.row && first.col.op == second.col.op &&
      first.col.bank == second.col.bank && first.col.col == second.col.col &&
      first.data == second.data && first.enables == second.enables;
endfunction

function automatic string pipe_record_name(pipe_pin_t record);
  string text;
  text = "";
  if (record.row.op != ROW_NOP) begin
    text = $sformatf("%s bank %0d row %0d", record.row.op.name(), record.row.bank, record.row.row);
  end
  if (record.col.op != COL_NOP) begin
    text = {
      text,
      text == "" ? "" : " + ",
      $sformatf("%s bank %0d col %0d", record.col.op.name(), record.col.bank, record.col.col)
    };
  end
  return text;
endfunction

// smallest gaps seen on the pins for each timing rule
typedef enum int {
  PIPE_RCD,
  PIPE_RP,
  PIPE_RAS,
  PIPE_RC,
  PIPE_RRD_L,
  PIPE_RRD_S,
  PIPE_FAW,
  PIPE_CCD_L,
  PIPE_CCD_S,
  PIPE_WTR,
  PIPE_WR,
  PIPE_RTP,
  PIPE_RTW,
  PIPE_RFC,
  PIPE_RFCPB,
  PIPE_RULES
} pipe_rule_e;

bit pipe_gaps_on = 1'b0;
cfg_timing_t pipe_gap_timing = PIPE_RESET_TIMING;
longint pipe_gap_min[PIPE_RULES];
longint pipe_gap_count[PIPE_RULES];

longint pipe_act[NUM_PC][NUM_BANKS];
longint pipe_pre[NUM_PC][NUM_BANKS];
longint pipe_rd[NUM_PC][NUM_BANKS];
longint pipe_wr[NUM_PC][NUM_BANKS];
bit pipe_open[NUM_PC][NUM_BANKS];
longint pipe_faw[NUM_PC][4];
int unsigned pipe_faw_next[NUM_PC];
longint pipe_act_like[NUM_PC];
int unsigned pipe_act_like_bank[NUM_PC];
longint pipe_rd_group[NUM_PC][PIPE_GROUPS];
longint pipe_wr_group[NUM_PC][PIPE_GROUPS];
longint pipe_rd_any[NUM_PC];
longint pipe_wr_any[NUM_PC];
longint pipe_refpb[NUM_PC][NUM_BANKS];
longint pipe_ref[NUM_PC];

function automatic void pipe_gaps_clear();
  for (int rule = 0; rule < PIPE_RULES; rule++) begin
    pipe_gap_min[rule]   = longint'(1) << 40;
    pipe_gap_count[rule] = 0;
  end
  for (int pc = 0; pc < NUM_PC; pc++) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pipe_act[pc][bank] = PIPE_NEVER;
      pipe_pre[pc][bank] = PIPE_NEVER;
      pipe_rd[pc][bank] = PIPE_NEVER;
      pipe_wr[pc][bank] = PIPE_NEVER;
      pipe_open[pc][bank] = 1'b0;
      pipe_refpb[pc][bank] = PIPE_NEVER;
    end
    for (int i = 0; i < 4; i++) pipe_faw[pc][i] = PIPE_NEVER;
    pipe_ref[pc] = PIPE_NEVER;
    for (int group = 0; group < PIPE_GROUPS; group++) begin
      pipe_rd_group[pc][group] = PIPE_NEVER;
      pipe_wr_group[pc][group] = PIPE_NEVER;
    end
    pipe_faw_next[pc] = 0;
    pipe_act_like[pc] = PIPE_NEVER;
    pipe_act_like_bank[pc] = 0;
    pipe_rd_any[pc] = PIPE_NEVER;
    pipe_wr_any[pc] = PIPE_NEVER;
  end
endfunction

function automatic void pipe_note(pipe_rule_e rule, longint since, longint now, longint extra = 0);
  if (since == PIPE_NEVER) return;
  if (now - since - extra < pipe_gap_min[rule]) pipe_gap_min[rule] = now - since - extra;
  pipe_gap_count[rule]++;
endfunction

// first cycle in which the bank could take a PRE, which an auto-precharge waits for
function automatic longint pipe_auto_pre(int unsigned pc, int unsigned bank, longint now);
  longint when;
  when = now;
  if (pipe_act[pc][bank] + longint'(pipe_gap_timing.tras) > when)
    when = pipe_act[pc][bank] + longint'(pipe_gap_timing.tras);
  if (pipe_rd[pc][bank] > pipe_act[pc][bank] &&
      pipe_rd[pc][bank] + longint'(pipe_gap_timing.trtp) > when)
    when = pipe_rd[pc][bank] + longint'(pipe_gap_timing.trtp);
  if (pipe_wr[pc][bank] > pipe_act[pc][bank] &&
      pipe_wr[pc][bank] + longint'(pipe_gap_timing.wl) + 1 + longint'(pipe_gap_timing.twr) > when)
    when = pipe_wr[pc][bank] + longint'(pipe_gap_timing.wl) + 1 + longint'(pipe_gap_timing.twr);
  return when;
endfunction

function automatic void pipe_act_like_note(int unsigned pc, int unsigned bank, longint now);
  if (pipe_act_like[pc] != PIPE_NEVER && pipe_act_like_bank[pc] != bank) begin
    if (pipe_act_like_bank[pc] / BANKS_PER_GROUP == bank / BANKS_PER_GROUP)
      pipe_note(PIPE_RRD_L, pipe_act_like[pc], now);
    else pipe_note(PIPE_RRD_S, pipe_act_like[pc], now);
  end
  pipe_note(PIPE_FAW, pipe_faw[pc][pipe_faw_next[pc]], now);
  pipe_faw[pc][pipe_faw_next[pc]] = now;
  pipe_faw_next[pc] = (pipe_faw_next[pc] + 1) % 4;
  pipe_act_like[pc] = now;
  pipe_act_like_bank[pc] = bank;
endfunction

function automatic void pipe_gap_row(int unsigned pc, row_cmd_t cmd, longint now);
  int unsigned bank;
  bank = int'(cmd.bank);
  if (cmd.op inside {ROW_ACT, ROW_REF, ROW_REFPB, ROW_MRS}) begin
    pipe_note(PIPE_RFC, pipe_ref[pc], now);
    pipe_ref[pc] = PIPE_NEVER;
  end
  case (cmd.op)
    ROW_REF: pipe_ref[pc] = now;
    ROW_ACT: begin
      if (pipe_refpb[pc][bank] > pipe_act[pc][bank])
        pipe_note(PIPE_RFCPB, pipe_refpb[pc][bank], now);
      pipe_note(PIPE_RC, pipe_act[pc][bank], now);
      if (pipe_pre[pc][bank] > pipe_act[pc][bank]) pipe_note(PIPE_RP, pipe_pre[pc][bank], now);
      pipe_act_like_note(pc, bank, now);
      pipe_act[pc][bank]  = now;
      pipe_open[pc][bank] = 1'b1;
    end
    ROW_REFPB: begin
      pipe_act_like_note(pc, bank, now);
      pipe_refpb[pc][bank] = now;
    end
    ROW_PRE: begin
      if (pipe_open[pc][bank]) begin
        pipe_note(PIPE_RAS, pipe_act[pc][bank], now);
        if (pipe_rd[pc][bank] > pipe_act[pc][bank]) pipe_note(PIPE_RTP, pipe_rd[pc][bank], now);
        if (pipe_wr[pc][bank] > pipe_act[pc][bank]) begin
          pipe_note(PIPE_WR, pipe_wr[pc][bank], now, longint'(pipe_gap_timing.wl) + 1);
        end
        pipe_pre[pc][bank] = now;
      end
      pipe_open[pc][bank] = 1'b0;
    end
    ROW_PREA: begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        pipe_pre[pc][other]  = now;
        pipe_open[pc][other] = 1'b0;
      end
    end
    default: ;
  endcase
endfunction

function automatic void pipe_gap_col(int unsigned pc, col_cmd_t cmd, longint now);
  int unsigned bank;
  int unsigned group;
  bank  = int'(cmd.bank);
  group = bank / BANKS_PER_GROUP;
  if (cmd.op == COL_NOP) return;
  if (pipe_rd[pc][bank] < pipe_act[pc][bank] && pipe_wr[pc][bank] < pipe_act[pc][bank])
    pipe_note(PIPE_RCD, pipe_act[pc][bank], now);
  if (cmd.op inside {COL_RD, COL_RDA}) begin
    for (int other = 0; other < PIPE_GROUPS; other++) begin
      pipe_note(other == group ? PIPE_CCD_L : PIPE_CCD_S, pipe_rd_group[pc][other], now);
    end
    if (pipe_wr_any[pc] > pipe_rd_any[pc]) begin
      pipe_note(PIPE_WTR, pipe_wr_any[pc], now, longint'(pipe_gap_timing.wl) + 1);
    end
    pipe_rd[pc][bank] = now;
    pipe_rd_group[pc][group] = now;
    pipe_rd_any[pc] = now;
  end else begin
    for (int other = 0; other < PIPE_GROUPS; other++) begin
      pipe_note(other == group ? PIPE_CCD_L : PIPE_CCD_S, pipe_wr_group[pc][other], now);
    end
    if (pipe_rd_any[pc] > pipe_wr_any[pc]) pipe_note(PIPE_RTW, pipe_rd_any[pc], now);
    pipe_wr[pc][bank] = now;
    pipe_wr_group[pc][group] = now;
    pipe_wr_any[pc] = now;
  end
  if (cmd.op inside {COL_RDA, COL_WRA}) begin
    pipe_pre[pc][bank]  = pipe_auto_pre(pc, bank, now);
    pipe_open[pc][bank] = 1'b0;
  end
endfunction

always @(posedge clk) begin
  if (pipe_gaps_on && rst_n) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pipe_gap_row(pc, phy_row_cmd[pc], cycle);
      pipe_gap_col(pc, phy_col_cmd[pc], cycle);
    end
  end
end

function automatic longint pipe_rule_value(pipe_rule_e rule);
  case (rule)
    PIPE_RCD: return longint'(pipe_gap_timing.trcd);
    PIPE_RP: return longint'(pipe_gap_timing.trp);
    PIPE_RAS: return longint'(pipe_gap_timing.tras);
    PIPE_RC: return longint'(pipe_gap_timing.trc);
    PIPE_RRD_L: return longint'(pipe_gap_timing.trrd_l);
    PIPE_RRD_S: return longint'(pipe_gap_timing.trrd_s);
    PIPE_FAW: return longint'(pipe_gap_timing.tfaw);
    PIPE_CCD_L: return longint'(pipe_gap_timing.tccd_l);
    PIPE_CCD_S: return longint'(pipe_gap_timing.tccd_s);
    PIPE_WTR: return longint'(pipe_gap_timing.twtr);
    PIPE_WR: return longint'(pipe_gap_timing.twr);
    PIPE_RTP: return longint'(pipe_gap_timing.trtp);
    PIPE_RFC: return longint'(pipe_gap_timing.trfc);
    PIPE_RFCPB: return longint'(pipe_gap_timing.trfcpb);
    default: return longint'(pipe_gap_timing.trtw);
  endcase
endfunction

function automatic string pipe_rule_name(pipe_rule_e rule);
  case (rule)
    PIPE_RCD: return "tRCD";
    PIPE_RP: return "tRP";
    PIPE_RAS: return "tRAS";
    PIPE_RC: return "tRC";
    PIPE_RRD_L: return "tRRD_L";
    PIPE_RRD_S: return "tRRD_S";
    PIPE_FAW: return "tFAW";
    PIPE_CCD_L: return "tCCD_L";
    PIPE_CCD_S: return "tCCD_S";
    PIPE_WTR: return "tWTR";
    PIPE_WR: return "tWR";
    PIPE_RTP: return "tRTP";
    PIPE_RFC: return "tRFC";
    PIPE_RFCPB: return "tRFCpb";
    default: return "tRTW";
  endcase
endfunction

// the smallest gap of each rule the phase drives equals the programmed value
task automatic pipe_gaps_check(string phase, pipe_rule_e rules[$]);
  foreach (rules[i]) begin
    pipe_rule_e rule;
    rule = rules[i];
    $display("exact_gaps %s: %s smallest gap %0d over %0d pairs, programmed %0d", phase,
             pipe_rule_name(rule), pipe_gap_count[rule] == 0 ? -1 : pipe_gap_min[rule],
             pipe_gap_count[rule], pipe_rule_value(rule));
    if (pipe_gap_count[rule] == 0) begin
      test_fail($sformatf("exact_gaps %s: no %s pair on the pins", phase, pipe_rule_name(rule)));
    end else if (pipe_gap_min[rule] != pipe_rule_value(rule)) begin
      test_fail($sformatf(
                "exact_gaps %s: smallest %s gap is %0d cycles, the programmed value is %0d",
                phase,
                pipe_rule_name(
                    rule
                ),
                pipe_gap_min[rule],
                pipe_rule_value(
                    rule
                )
                ));
    end
  end
endtask

// lines of one bank in random rows, visited one to three lines at a time
task automatic pipe_row_misses(int unsigned bank, int unsigned visits, bit write);
  for (int visit = 0; visit < int'(visits); visit++) begin
    int unsigned lines;
    int unsigned row;
    int unsigned slot;
    lines = $urandom_range(3, 1);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      row  = $urandom_range((1 << ROW_BITS) - 1);
      slot = $urandom_range(DATA_SLOTS - 4);
      for (int line = 0; line < int'(lines); line++) begin
        if (write) write_line(random_id(16), line_addr(pc, bank, row, slot + line));
        else read_line(random_id(16), line_addr(pc, bank, row, slot + line));
      end
    end
    throttle(24);
  end
  wait_idle();
endtask

// every rule that host traffic can drive to its limit is met with no cycle to spare (DR-19)
task automatic test_pipe_exact_gaps();
  pipe_rule_e rules[$];
  cfg_timing_t slow_rc;
  logic [AXI_ADDR_W-1:0] rows[$];
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);

  // random reads across banks
  pipe_gap_timing = PIPE_RESET_TIMING;
  pipe_gaps_clear();
  pipe_gaps_on = 1'b1;
  for (int n = 0; n < 1200; n++) begin
    read_line(random_id(32), random_line());
    throttle(32);
  end
  wait_idle();
  pipe_gaps_on = 1'b0;
  rules = '{PIPE_RRD_L, PIPE_RRD_S, PIPE_FAW, PIPE_RCD, PIPE_CCD_L, PIPE_CCD_S, PIPE_RFCPB};
  pipe_gaps_check("random reads", rules);

  // row misses on one bank, closed by PRE
  reg_write(REG_SCHED_PAGE, PIPE_PAGE_NO_AUTO);
  pipe_gaps_clear();
  pipe_gaps_on = 1'b1;
  pipe_row_misses($urandom_range(NUM_BANKS - 1), 150, 1'b0);
  pipe_gaps_on = 1'b0;
  rules = '{PIPE_RP, PIPE_RAS, PIPE_RTP, PIPE_RCD};
  pipe_gaps_check("read misses", rules);

  reg_write(REG_SCHED_WM, PIPE_WM_EAGER);
  pipe_gaps_clear();
  pipe_gaps_on = 1'b1;
  pipe_row_misses($urandom_range(NUM_BANKS - 1), 150, 1'b1);
  pipe_gaps_on = 1'b0;
  rules = '{PIPE_WR, PIPE_RP};
  pipe_gaps_check("write misses", rules);

  // turnarounds on open rows
  reg_write(REG_SCHED_PAGE, PIPE_PAGE_RESET);
  for (int i = 0; i < 4; i++) rows.push_back(random_page());
  pipe_gaps_clear();
  pipe_gaps_on = 1'b1;
  for (int n = 0; n < 1200; n++) begin
    logic [AXI_ADDR_W-1:0] addr;
    addr = rows[$urandom_range(rows.size()-1)] + AXI_ADDR_W'(64 * $urandom_range(63));
    if ($urandom_range(1) == 0) write_line(random_id(16), addr);
    else read_line(random_id(16), addr);
    throttle(16);
  end
  wait_idle();
  pipe_gaps_on = 1'b0;
  rules = '{PIPE_WTR, PIPE_RTW};
  pipe_gaps_check("turnarounds", rules);
  reg_write(REG_SCHED_WM, PIPE_WM_RESET);

  // all-bank refresh postponed by at most one interval, under random reads
  reg_write(REG_REF_CTRL, 32'h0000_0100);
  pipe_gaps_clear();
  pipe_gaps_on = 1'b1;
  for (int n = 0; n < 2400; n++) begin
    read_line(random_id(32), random_line());
    throttle(32);
  end
  wait_idle();
  pipe_gaps_on = 1'b0;
  rules = '{PIPE_RFC};
  pipe_gaps_check("all-bank refresh", rules);
  reg_write(REG_REF_CTRL, 32'h0008_0801);

  // tRC is below tRAS + tRP in the reset set, so a set with a longer tRC is committed for it
  slow_rc = PIPE_RESET_TIMING;
  slow_rc.trc = 8'd30;
  program_timing(slow_rc);
  commit_timing(slow_rc, "exact_gaps tRC");
  pipe_gap_timing = slow_rc;
  reg_write(REG_SCHED_PAGE, PIPE_PAGE_NO_AUTO);
  pipe_gaps_clear();
  pipe_gaps_on = 1'b1;
  pipe_row_misses($urandom_range(NUM_BANKS - 1), 120, 1'b0);
  pipe_gaps_on = 1'b0;
  rules = '{PIPE_RC, PIPE_RCD};
  pipe_gaps_check("read misses with tRC 30", rules);
  reg_write(REG_SCHED_PAGE, PIPE_PAGE_RESET);
endtask

// a read that hits a clean cache entry, and a miss of another group right behind it that must
// evict some entry (DR-15)
task automatic test_pipe_cbc_realloc();
  int unsigned max_delay;
  int unsigned rounds;
  int unsigned flips;
  int spacing[int];
  longint a_pins;
  longint b_pins;
  logic [31:0] baseline[NUM_PC][4];
  logic [31:0] after[NUM_PC][4];
  longint hits;
  longint misses;
  if (!$value$plusargs("MAX_DELAY=%d", max_delay)) max_delay = 24;
  ecc_start();
  for (int pc = 0; pc < NUM_PC; pc++) cbc_counts(pc, baseline[pc]);
  rounds = 0;
  flips  = 0;
  for (int delay = 0; delay <= int'(max_delay); delay++) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      ecc_line_t a;
      ecc_line_t b;
      ecc_line_t others[$];
      logic [LINE_W-1:0] a_data;
      logic [LINE_W-1:0] b_data;
      logic [LINE_W-1:0] unused;
      logic [AXI_ID_W-1:0] a_id;
      logic [AXI_ID_W-1:0] b_id;
      longint a_ar;
      longint b_ar;
      bit a_seen;
      bit b_seen;
      a = fresh_line(pc);
      b = a;
      b.slot = (a.slot + 4 + 4 * $urandom_range(5)) % DATA_SLOTS;
      ecc_preload(a, a_data);
      ecc_preload(b, b_data);

      // the entry of A is allocated first and fifteen other groups fill the cache behind it, so
      // the miss of B finds a full cache with the entry of A as its oldest
      read_line(ecc_id(), addr_of(a));
      wait_idle();
      for (int n = 0; n < 15; n++) begin
        others.push_back(fresh_line(pc));
        ecc_preload(others[n], unused);
        read_line(ecc_id(), addr_of(others[n]));
      end
      wait_idle();

      // a hit with one data bit flipped on its way out, B misses delay cycles after it
      flip_data(a.pc, a.bank, a.row, a.slot, $urandom_range(7), $urandom_range(63), -1, 1'b0);
      flips++;
      a_id = ecc_id();
      b_id = ecc_id();
      pipe_pins[pc].delete();
      pipe_recording = 1'b1;
      read_line(a_id, addr_of(a));
      wait_ar(a_id);
      a_ar = cycle;
      repeat (delay) @(posedge clk);
      read_line(b_id, addr_of(b));
      a_seen = 1'b0;
      b_seen = 1'b0;
      b_ar   = -1;
      while (!(a_seen && b_seen)) begin
        @(posedge clk);
        if (arvalid && arready && arid == b_id) b_ar = cycle;
        if (rvalid && rready && (rid == a_id || rid == b_id)) begin
          if (rresp !== AXI_RESP_OKAY || ruser !== 1'b0 || rdata !== (rid == a_id ? a_data : b_data)) begin
            test_fail($sformatf(
                      "cbc_realloc delay %0d: %s read of %s resp %0d ruser %0b data %s",
                      delay,
                      rid == a_id ? "hit" : "miss",
                      line_name(
                          rid == a_id ? a : b
                      ),
                      rresp,
                      ruser,
                      rdata === (rid == a_id ? a_data : b_data) ? "right" : "wrong"
                      ));
          end
          if (rid == a_id) a_seen = 1'b1;
          else b_seen = 1'b1;
        end
      end
      pipe_recording = 1'b0;

      // the fill of B against the first data burst of A on the pins
      a_pins = -1;
      b_pins = -1;
      foreach (pipe_pins[pc][i]) begin
        if (!(pipe_pins[pc][i].col.op inside {COL_RD, COL_RDA})) continue;
        if (a_pins < 0 && pipe_pins[pc][i].col.bank == a.bank &&
            pipe_pins[pc][i].col.col / 2 == a.slot)
          a_pins = pipe_pins[pc][i].cycle;
        if (b_pins < 0 && pipe_pins[pc][i].col.bank == b.bank &&
            pipe_pins[pc][i].col.col == check_column_of(
                b.slot
            ))
          b_pins = pipe_pins[pc][i].cycle;
      end
      if (a_pins >= 0 && b_pins >= 0) begin
        if (spacing.exists(int'(b_pins - a_pins))) spacing[int'(b_pins-a_pins)]++;
        else spacing[int'(b_pins-a_pins)] = 1;
      end
      if (trace) begin
        $display("cbc_realloc: pc%0d delay %0d, AR of B %0d cycles after A, fill %0d after A", pc,
                 delay, b_ar - a_ar, b_pins - a_pins);
      end
      rounds++;
    end
  end
  wait_idle();
  wait_cycles(LOG_SETTLE);
  if (transient_flips_pending() != 0)
    test_fail($sformatf("cbc_realloc: %0d flips never applied", transient_flips_pending()));
  expect_counts(flips, 0, "cbc_realloc: one corrected word per hit");
  hits   = 0;
  misses = 0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    cbc_counts(pc, after[pc]);
    hits += longint'(after[pc][0] - baseline[pc][0]);
    misses += longint'(after[pc][1] - baseline[pc][1]);
  end
  $display("cbc_realloc: %0d rounds, %0d hits and %0d misses counted by the caches", rounds, hits,
           misses);

  foreach (spacing[gap]) begin
    $display("cbc_realloc: fill of B %0d cycles after the first burst of A in %0d rounds", gap,
             spacing[gap]);
  end
  if (!spacing.exists(1) && !spacing.exists(2)) begin
    test_fail("cbc_realloc: no fill of B right behind a data burst of A");
  end

  // every round has one hit of A and seventeen misses
  if (hits < longint'(rounds) || misses < 17 * longint'(rounds)) begin
    test_fail($sformatf(
              "cbc_realloc: %0d hits and %0d misses, the rounds need %0d and %0d",
              hits,
              misses,
              rounds,
              17 * rounds
              ));
  end
endtask

// a read of a line inserted around the pick of its full-line write, whose buffer slot other writes
// wait for (DR-16)
task automatic test_pipe_fwd_after_pick();
  int unsigned rounds;
  int offsets[int];
  int covered;
  int earliest;
  int unsigned held;
  bit held_offsets[int];
  longint held_longest;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 56;
  held = 0;
  held_longest = 0;
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  reg_write(REG_SCHED_WM, PIPE_WM_EAGER);
  for (int round = 0; round < int'(rounds); round++) begin
    int unsigned pc;
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    int unsigned delay;
    logic [AXI_ADDR_W-1:0] addr;
    logic [LINE_W-1:0] old_data;
    logic [LINE_W-1:0] new_data;
    logic [LINE_W-1:0] seen;
    logic [AXI_ID_W-1:0] w_id;
    logic [AXI_ID_W-1:0] r_id;
    longint b_cycle;
    longint r_ar;
    longint w_pins;
    longint start;
    longint r_done;
    longint act_at;
    pc = round % NUM_PC;
    bank = $urandom_range(NUM_BANKS - 1);
    row = $urandom_range((1 << ROW_BITS) - 1);
    slot = $urandom_range(DATA_SLOTS - 1);
    addr = line_addr(pc, bank, row, slot);
    old_data = random_data();
    preload_line(pc, bank, row, slot, old_data);
    new_data = random_data();

    // other writes fill the buffer ahead of W and wait for its slot behind it
    for (int n = 0; n < int'($urandom_range(24, 8)); n++) begin
      write_line(random_id(16) | 16'h1, random_line());
    end
    w_id = 16'h7000 + 16'(round);
    write_line_data(w_id, addr, new_data, '1);
    for (int n = 0; n < 70; n++) write_line(random_id(16) | 16'h1, random_line());

    // W opens its row, and its first burst can follow tRCD after the ACT, so the AR of the line
    // is sent a swept number of cycles after that ACT
    delay   = (round / NUM_PC) % (int'(PIPE_RESET_TIMING.trcd) + 2);
    b_cycle = -1;
    w_pins  = -1;
    r_ar    = -1;
    start   = cycle;
    while (cycle - start < 20000) begin
      @(posedge clk);
      if (bvalid && bready && bid == w_id) b_cycle = cycle;
      if (phy_row_cmd[pc].op == ROW_ACT && phy_row_cmd[pc].bank == bank &&
          phy_row_cmd[pc].row == row)
        break;
    end
    act_at = cycle;
    if (cycle - start >= 20000) begin
      test_fail($sformatf("fwd_after_pick round %0d: no ACT of the written row", round));
    end
    repeat (delay) begin
      @(posedge clk);
      if (bvalid && bready && bid == w_id) b_cycle = cycle;
      if (phy_col_cmd[pc].op inside {COL_WR, COL_WRA} && phy_col_cmd[pc].bank == bank &&
          phy_col_cmd[pc].col == 2 * slot && phy_wdata[pc] == new_data[BURST_W-1:0])
        w_pins = cycle;
    end
    r_id = 16'h7800 + 16'(round);
    read_line(r_id, addr);
    while (1) begin
      @(posedge clk);
      if (bvalid && bready && bid == w_id) b_cycle = cycle;
      if (arvalid && arready && arid == r_id) r_ar = cycle;
      if (phy_col_cmd[pc].op inside {COL_WR, COL_WRA} && phy_col_cmd[pc].bank == bank &&
          phy_col_cmd[pc].col == 2 * slot && phy_wdata[pc] == new_data[BURST_W-1:0])
        w_pins = cycle;
      if (rvalid && rready && rid == r_id) break;
    end
    seen = rdata;
    if (rresp !== AXI_RESP_OKAY) begin
      test_fail($sformatf("fwd_after_pick round %0d: read answered %0d", round, rresp));
    end else if (seen !== new_data &&
                 !(seen === old_data && (b_cycle < 0 || r_ar <= b_cycle))) begin
      test_fail($sformatf(
                "fwd_after_pick round %0d: read of pc%0d bank %0d row %0d slot %0d returned %s",
                round,
                pc,
                bank,
                row,
                slot,
                seen === old_data ? "the old data after B" : "data of no write to the line"
                ));
    end
    r_done = cycle;
    while (w_pins < 0 && cycle - r_done < 5000) begin
      @(posedge clk);
      if (phy_col_cmd[pc].op inside {COL_WR, COL_WRA} && phy_col_cmd[pc].bank == bank &&
          phy_col_cmd[pc].col == 2 * slot && phy_wdata[pc] == new_data[BURST_W-1:0])
        w_pins = cycle;
    end
    if (w_pins < 0) begin
      test_fail($sformatf("fwd_after_pick round %0d: W never reached the pins", round));
    end else if (w_pins - act_at != longint'(PIPE_RESET_TIMING.trcd)) begin
      held++;
      if (w_pins - act_at > held_longest) held_longest = w_pins - act_at;
      if (r_ar >= 0) held_offsets[int'(r_ar-act_at-longint'(PIPE_RESET_TIMING.trcd))] = 1'b1;
    end else if (r_ar >= 0) begin
      if (offsets.exists(int'(r_ar - w_pins))) offsets[int'(r_ar-w_pins)]++;
      else offsets[int'(r_ar-w_pins)] = 1;
    end
    if (trace) begin
      $display("fwd_after_pick round %0d: delay %0d, AR %0d, first WR of W on the pins %0d, B %0d",
               round, delay, r_ar, w_pins, b_cycle);
    end
    wait_idle();
  end
  reg_write(REG_SCHED_WM, PIPE_WM_RESET);

  // W's first burst follows its ACT by exactly tRCD unless something holds it, and a read inserted
  // before the pick can hold W until the read has been answered from W's slot. The sweep must
  // cross that boundary: a read one cycle before the first offset at which W went at tRCD held W,
  // and reads on the first three such offsets did not.
  earliest = 1000;
  foreach (offsets[offset]) begin
    $display("fwd_after_pick: AR %0d cycles after the first WR of the write in %0d rounds", offset,
             offsets[offset]);
    if (offset < earliest) earliest = offset;
  end
  covered = 0;
  for (int offset = earliest; offset < earliest + 3; offset++)
    if (offsets.exists(offset)) covered++;
  $display("fwd_after_pick: %0d rounds held W past tRCD, up to %0d cycles after its ACT", held,
           held_longest);
  $display("fwd_after_pick: %0d of the three offsets from %0d covered", covered, earliest);
  if (held == 0) test_fail("fwd_after_pick: no read arrived before the pick of its write");
  if (!held_offsets.exists(earliest - 1)) begin
    test_fail(
        $sformatf(
        "fwd_after_pick: no held write with its read %0d cycles after ACT + tRCD", earliest - 1));
  end
  if (covered < 3) test_fail("fwd_after_pick: the sweep missed a cycle right after the pick");
endtask

// an exit condition on one lane around the cycle the other lane takes PDE or SRE (DR-17)
logic [7:0] pipe_sequence[NUM_PC] = '{default: 8'd0};
longint pipe_power_offsets[string][int];
longint pipe_low_power_commands = 0;
int unsigned pipe_owed_max = 0;

// a scheduled command on a lane while the other lane is still in power-down or self-refresh
always @(negedge clk) begin
  if (pipe_recording && rst_n) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if ((phy_col_cmd[pc].op != COL_NOP || phy_row_cmd[pc].op inside {ROW_ACT, ROW_PRE, ROW_REFPB, ROW_REF}) &&
          (dev_power_down(
              1 - pc
          ) || dev_self_refresh(
              1 - pc
          ))) begin
        pipe_low_power_commands++;
        if (pipe_low_power_commands <= 5) begin
          test_fail($sformatf(
                    "power_take: pc%0d issued a command at cycle %0d while pc%0d is in a low-power state",
                    pc,
                    cycle - 1,
                    1 - pc
                    ));
        end
      end
    end
  end
end

function automatic void pipe_power_count(string kind, int offset);
  if (pipe_power_offsets.exists(kind) && pipe_power_offsets[kind].exists(offset))
    pipe_power_offsets[kind][offset]++;
  else pipe_power_offsets[kind][offset] = 1;
endfunction

// one read on the lane, answered within the bound
task automatic pipe_power_read(int unsigned pc, longint bound, string what, output longint ar_at,
                               output longint r_at);
  logic [AXI_ID_W-1:0] id;
  longint start;
  id = 16'h6000 + 16'($urandom_range(255));
  read_line(id, line_addr(
            pc,
            $urandom_range(
                NUM_BANKS - 1
            ),
            $urandom_range(
                (1 << ROW_BITS) - 1
            ),
            $urandom_range(
                DATA_SLOTS - 1)
            ));
  ar_at = -1;
  r_at  = -1;
  start = cycle;
  while (cycle - start < bound + 2000) begin
    @(posedge clk);
    if (arvalid && arready && arid == id) ar_at = cycle;
    if (rvalid && rready && rid == id) begin
      r_at = cycle;
      break;
    end
  end
  if (ar_at < 0 || cycle - ar_at > bound) begin
    test_fail($sformatf(
              "power_take %s: read on pc%0d took %0d cycles from AR, bound %0d",
              what,
              pc,
              ar_at < 0 ? -1 : cycle - ar_at,
              bound
              ));
  end
endtask

// entry point after a read's data, with no stimulus
// Let the channel enter once before the read, because the refreshes after initialization can
// still hold it back. The lead counts from R and not from AR, so a wake or a refresh ahead of the
// ACT does not move it.
task automatic pipe_power_calibrate(bit self_refresh, output longint lead);
  longint ar_at;
  longint r_at;
  bit entered;
  wait_power_entry(self_refresh, 20000, entered);
  pipe_power_read(0, 2000, "calibration", ar_at, r_at);
  wait_power_entry(self_refresh, 20000, entered);
  lead = (self_refresh ? last_sre[0] : last_pde[0]) - r_at;
  $display("power_take: %s %0d cycles after the last R", self_refresh ? "SRE" : "PDE", lead);
endtask

task automatic pipe_power_sweep(bit self_refresh, longint lead, int first, int last);
  for (int offset = first; offset <= last; offset++) begin
    for (int step = 0; step < (self_refresh ? 2 : 1) * NUM_PC; step++) begin
      int unsigned pc;
      longint ar_at;
      longint r_at;
      longint target;
      longint seen_entry;
      longint baseline;
      bit frame;
      string kind;
      pc    = step % NUM_PC;
      frame = step >= NUM_PC;
      kind  = {self_refresh ? "SRE" : "PDE", frame ? " frame" : " read"};

      // a request on pc, then the stimulus on the other lane around the expected entry
      pipe_power_read(pc, 2000, "warm-up", ar_at, r_at);
      baseline = self_refresh ? sre_count[pc] : pde_count[pc];
      target   = r_at + lead + longint'(offset);
      if (frame) begin
        longint frame_start;
        longint start;
        int unsigned bank;
        int unsigned row;
        bank = $urandom_range(NUM_BANKS - 1);
        row  = $urandom_range((1 << ROW_BITS) - 1);

        // the receiver is busy from the first strobe of the frame
        while (cycle < target - 2) @(posedge clk);
        frame_start = -1;
        fork
          send_frame(1 - pc, weak_row_frame(pipe_sequence[1-pc], bank, row), 0);
          begin
            do @(posedge clk); while (sb_strobe[1-pc] !== 1'b1);
            frame_start = cycle;
          end
        join
        pipe_sequence[1-pc]++;
        start = cycle;
        while (!(phy_row_cmd[1-pc].op == ROW_ACT && phy_row_cmd[1-pc].bank == bank &&
                 phy_row_cmd[1-pc].row == row) && cycle - start < 2000) begin
          @(posedge clk);
        end
        if (cycle - start >= 2000) begin
          test_fail($sformatf(
                    "power_take %s: no ACT of the framed row on pc%0d in 2000 cycles", kind, 1 - pc
                    ));
        end
        ar_at = frame_start;
      end else begin
        while (cycle < target - 1) @(posedge clk);
        pipe_power_read(1 - pc, longint'(PIPE_RESET_TIMING.txs) + 400, kind, ar_at, r_at);
      end
      for (int lane = 0; lane < NUM_PC; lane++) begin
        logic [31:0] status;
        reg_read(ref_stat(lane, 0), status);
        if (int'(status[4:0]) > pipe_owed_max) pipe_owed_max = int'(status[4:0]);
      end
      seen_entry = self_refresh ? last_sre[pc] : last_pde[pc];
      if ((self_refresh ? sre_count[pc] : pde_count[pc]) != baseline) begin
        pipe_power_count(kind, int'(ar_at - seen_entry));
      end else begin
        pipe_power_count(kind, 1000);
      end
    end
  end
endtask

task automatic test_pipe_power_take();
  longint entries[NUM_PC];
  longint exits[NUM_PC];
  longint lead;
  longint start;
  logic [31:0] status;
  int covered;
  set_device_scale(256);

  // message mode, so frames reach the deadline queues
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
    test_fail($sformatf("power_take: RET_STATUS %h, message mode not in effect", status));
    return;
  end
  u_axi.set_gaps(0, 0, 0, 0, 0);
  pipe_recording = 1'b1;

  for (int pc = 0; pc < NUM_PC; pc++) begin
    entries[pc] = pde_count[pc] + sre_count[pc];
    exits[pc]   = pdx_count[pc] + srx_count[pc];
  end
  power_setup(1'b1, 1'b0, 8, 32'd400000);
  pipe_power_calibrate(1'b0, lead);
  pipe_power_sweep(1'b0, lead, -6, 4);

  power_setup(1'b0, 1'b1, 8, 60);
  pipe_power_calibrate(1'b1, lead);
  pipe_power_sweep(1'b1, lead, -8, 6);

  // both lanes leave every low-power state once the enables are cleared
  reg_write(REG_PWR_CTRL, 32'h0);
  wait_cycles(400);
  pipe_recording = 1'b0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    $display("power_take: pc%0d %0d PDE, %0d PDX, %0d SRE, %0d SRX", pc, pde_count[pc],
             pdx_count[pc], sre_count[pc], srx_count[pc]);
    if (pde_count[pc] + sre_count[pc] - entries[pc] != pdx_count[pc] + srx_count[pc] - exits[pc]) begin
      test_fail($sformatf(
                "power_take: pc%0d took %0d entries and %0d exits in the test",
                pc,
                pde_count[pc] + sre_count[pc] - entries[pc],
                pdx_count[pc] + srx_count[pc] - exits[pc]
                ));
    end
    if (dev_power_down(pc) || dev_self_refresh(pc))
      test_fail($sformatf("power_take: pc%0d device still in a low-power state", pc));
  end

  // POSTPONE_MAX keeps its reset value of 8
  $display("power_take: at most %0d refreshes owed after a round", pipe_owed_max);
  if (pipe_owed_max > 8) begin
    test_fail($sformatf("power_take: %0d refreshes owed, POSTPONE_MAX is 8", pipe_owed_max));
  end

  // each kind of entry met its stimulus close to the entry on the other lane
  covered = 0;
  foreach (pipe_power_offsets[kind]) begin
    bit close;
    close = 1'b0;
    foreach (pipe_power_offsets[kind][offset]) begin
      $display("power_take: %s arrived %0d cycles after the entry in %0d rounds%s", kind, offset,
               pipe_power_offsets[kind][offset], offset == 1000 ? " (no entry)" : "");
      if (offset >= -4 && offset <= 1) close = 1'b1;
    end
    if (!close) begin
      test_fail($sformatf("power_take: no %s from 4 cycles before to 1 after the entry", kind));
    end
    covered++;
  end
  if (covered != 3) test_fail($sformatf("power_take: %0d kinds of stimulus, expected 3", covered));
endtask

// parity errors reported while commands are being chosen (DR-18)
task automatic test_pipe_parity_hold();
  int unsigned errors;
  int unsigned dense;
  int unsigned ignored_total;
  bit running;
  longint offset[NUM_PC];
  if (!$value$plusargs("COUNT=%d", errors)) errors = 32;
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  @(negedge clk);
  for (int pc = 0; pc < NUM_PC; pc++) offset[pc] = cycle - dev_now(pc);
  pipe_recording = 1'b1;
  running = 1'b1;
  dense = 0;
  ignored_total = 0;
  fork
    begin
      while (running) replay_traffic(20, 4, 40, 24);
    end
    begin
      for (int n = 0; n < int'(errors); n++) begin
        int unsigned pc;
        longint fail_at;
        longint clear_at;
        longint report_at;
        int unsigned first;
        int unsigned matched;
        int unsigned last_match;
        int unsigned busy;
        pipe_pin_t ignored[$];
        pipe_pin_t acked[$];
        pc = n % NUM_PC;
        wait_cycles($urandom_range(400, 250));
        pipe_pins[pc].delete();
        pipe_clears[pc].delete();
        fail_at = dev_now(pc) + 2 + longint'(n % 7);
        dev_inject_at(pc, fail_at, "report");
        fail_at += offset[pc];
        report_at = fail_at + longint'(tb_par_lat);
        while (pipe_clears[pc].size() == 0 && cycle - fail_at < 5000) @(posedge clk);
        if (pipe_clears[pc].size() == 0) begin
          test_fail($sformatf("parity_hold error %0d: no clear on pc%0d", n, pc));
          continue;
        end
        clear_at = pipe_clears[pc][0];
        wait_cycles(600);

        // commands from the failed cycle to the clear were ignored, the earlier ones executed
        first = pipe_pins[pc].size();
        busy  = 0;
        foreach (pipe_pins[pc][i]) begin
          longint at;
          at = pipe_pins[pc][i].cycle;
          if (at >= report_at - 1 && at <= report_at + 2) busy++;
          if (at < fail_at) acked.push_back(pipe_pins[pc][i]);
          else if (at < clear_at) ignored.push_back(pipe_pins[pc][i]);
          else if (first == pipe_pins[pc].size()) first = i;
        end
        if (busy == 4) dense++;
        ignored_total += ignored.size();

        // every ignored cycle comes back in order, row and column records together
        matched = 0;
        last_match = first;
        for (int i = first; i < pipe_pins[pc].size() && matched < ignored.size(); i++) begin
          if (pipe_same_records(pipe_pins[pc][i], ignored[matched])) begin
            matched++;
            last_match = i;
          end
        end
        if (trace || matched != ignored.size()) begin
          $display(
              "parity_hold error %0d: pc%0d failed at %0d, report %0d, clear %0d, %0d ignored, %0d replayed",
              n, pc, fail_at, report_at, clear_at, ignored.size(), matched);
        end
        if (matched != ignored.size()) begin
          test_fail($sformatf(
                    "parity_hold error %0d: pc%0d ignored cycle %0d (%s) not replayed in order",
                    n,
                    pc,
                    ignored[matched].cycle,
                    pipe_record_name(
                        ignored[matched]
                    )
                    ));
        end

        // no write the device executed before the error comes again in the recovery
        for (int i = first; i <= int'(last_match) && i < pipe_pins[pc].size(); i++) begin
          if (!(pipe_pins[pc][i].col.op inside {COL_WR, COL_WRA})) continue;
          foreach (acked[j]) begin
            if (acked[j].cycle >= fail_at - 32 && acked[j].col.op inside {COL_WR, COL_WRA} &&
                acked[j].col.bank == pipe_pins[pc][i].col.bank &&
                acked[j].col.col == pipe_pins[pc][i].col.col &&
                acked[j].data == pipe_pins[pc][i].data &&
                acked[j].enables == pipe_pins[pc][i].enables) begin
              test_fail($sformatf(
                        "parity_hold error %0d: pc%0d write of cycle %0d executed and sent again at %0d",
                        n,
                        pc,
                        acked[j].cycle,
                        pipe_pins[pc][i].cycle
                        ));
            end
          end
        end
      end
      running = 1'b0;
    end
  join
  pipe_recording = 1'b0;
  read_back_pages();
  $display(
      "parity_hold: %0d errors, %0d commands ignored and replayed, %0d errors with commands on the pins in every cycle around the report",
      errors, ignored_total, dense);
  if (ignored_total == 0) test_fail("parity_hold: no command was ignored");
  if (dense == 0) test_fail("parity_hold: no error met commands in every cycle around its report");
endtask

task automatic run_pipe_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "pipe_cbc_realloc": fork begin test_random_start(); test_pipe_cbc_realloc(); end join
    "pipe_fwd_after_pick": fork begin test_random_start(); test_pipe_fwd_after_pick(); end join
    "pipe_power_take": fork begin test_random_start(); test_pipe_power_take(); end join
    "pipe_parity_hold": fork begin test_random_start(); test_pipe_parity_hold(); end join
    "pipe_exact_gaps": fork begin test_random_start(); test_pipe_exact_gaps(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
