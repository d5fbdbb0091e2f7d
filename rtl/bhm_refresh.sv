`include "bhm_assert.svh"

module bhm_refresh
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // settings and the active timing set
    input  cfg_refresh_t       cfg_i,
    input  cfg_timing_t        cfg_timing_i,
    input  logic               tim_commit_i,
    output logic               tim_commit_done_o,
    output cfg_timing_t        cfg_timing_o,
    input  logic         [1:0] temp_shift_i,
    input  logic               fallback_i,
    input  logic               self_refresh_i,

    // tracker
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic [NUM_BANKS-1:0] pre_ok_i,
    input logic [NUM_BANKS-1:0] refpb_ok_i,
    input logic [NUM_BANKS-1:0] bank_idle_i,
    input logic                 prea_ok_i,
    input logic                 ref_ok_i,
    input logic                 ref_busy_i,
    input logic [NUM_BANKS-1:0] refpb_busy_i,

    // queue summaries and the command chosen this cycle
    input logic     [NUM_BANKS-1:0] queued_hits_i,
    input logic     [NUM_BANKS-1:0] queued_any_i,
    input logic                     weak_pending_i,
    input row_cmd_t                 row_cmd_i,

    // row-slot request
    output logic                     req_valid_o,
    output row_cmd_t                 req_cmd_o,
    output logic                     req_urgent_o,
    input  logic                     req_gnt_i,
    output logic     [NUM_BANKS-1:0] hold_o,

    // busy extension reports
    input logic        busy_ext_valid_i,
    input logic [15:0] busy_ext_cycles_i,
    input logic        busy_timeout_i,

    // parity recovery, which stops scheduling
    input logic parity_recovery_i,

    output logic        urgent_o,
    output ref_status_t status_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned STEP_W = 11;
  localparam int unsigned PHASE_W = 17;
  localparam int unsigned BALANCE_W = 11;
  localparam int unsigned LIMIT_W = 14;
  localparam int unsigned EPOCH_W = 14 + BANK_W;
  localparam int unsigned POSTPONE_W = 4;
  localparam int unsigned COUNT16_W = 16;
  localparam int unsigned COUNT32_W = 32;
  localparam int unsigned FALLBACK_SHIFT = 2;
  localparam int unsigned TIERS = 5;
  localparam int unsigned URGENT_LEAD_SHIFT = 4;
  localparam int unsigned REFPB_MIN_INTERVAL = 16;
  localparam int unsigned REFPB_MIN_INTERVAL_NO_POSTPONE = 24;
  localparam int BALANCE_MAX = 2 ** (BALANCE_W - 1) - 1;
  localparam int LOW_NONE = 2 ** (LIMIT_W - 2) - 1;
  localparam int unsigned URGENT_CLAIMS = 3;
  localparam int unsigned CLAIM_W = $clog2(NUM_BANKS + 1);
  localparam int unsigned PAY_DOWN_REFS = 2;

  `BHM_ASSERT_INIT(RefreshBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)

  typedef logic signed [BALANCE_W-1:0] balance_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;

  // active timing set and the shadow commit
  cfg_timing_t active_q;
  logic        commit_pending_q;
  logic        commit_done_q;
  logic        ref_chosen;

  assign ref_chosen = row_cmd_i.op == ROW_REF && bank_open_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= TIMING_DEFAULT;
      commit_pending_q <= 1'b0;
      commit_done_q    <= 1'b0;
    end else begin
      commit_done_q <= 1'b0;
      if (commit_pending_q && ref_chosen) begin
        active_q         <= cfg_timing_i;
        commit_pending_q <= 1'b0;
        commit_done_q    <= 1'b1;
      end
      if (tim_commit_i) commit_pending_q <= 1'b1;
    end
  end

  assign cfg_timing_o      = active_q;
  assign tim_commit_done_o = commit_done_q;

  // the device refreshes itself in self-refresh, so nothing is owed meanwhile
  logic running;

  assign running = enable_i && !self_refresh_i;

  // rate, registered for the interval counter because the inputs are late in the cycle
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_q;
  logic [ STEP_W-1:0] step_q;

  assign shift = SHIFT_W'(temp_shift_i) + (fallback_i ? SHIFT_W'(FALLBACK_SHIFT) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
      step_q  <= STEP_W'(NUM_BANKS);
    end else begin
      shift_q <= shift;
      step_q  <= STEP_W'(NUM_BANKS) << shift;
    end
  end

  // bank intervals: NUM_BANKS << shift per cycle against tREFI, with the remainder kept
  logic [PHASE_W-1:0] trefi;
  logic [  PHASE_W:0] trefi_twice;
  logic [PHASE_W-1:0] phase_sum;
  logic [PHASE_W-1:0] phase_lead;
  logic [  PHASE_W:0] past_one;
  logic [  PHASE_W:0] past_two;
  logic               lead_one;
  logic               lead_two;
  logic               close_d;
  logic [PHASE_W-2:0] phase_q;
  logic [PHASE_W-2:0] phase_d;
  logic               tick;
  logic               close_q;

  assign trefi       = PHASE_W'(active_q.trefi);
  assign trefi_twice = {trefi, 1'b0};
  assign phase_sum   = PHASE_W'(phase_q) + PHASE_W'(step_q);
  assign phase_lead  = phase_sum + (PHASE_W'(step_q) << URGENT_LEAD_SHIFT);

  // The sums are compared with one and with two intervals side by side, so the remainder and
  // the lead check do not wait for the tick. The top bit of each difference is its sign.
  assign past_one    = {1'b0, phase_sum} - {1'b0, trefi};
  assign past_two    = {1'b0, phase_sum} - trefi_twice;
  assign tick        = running && !past_one[PHASE_W];
  assign lead_one    = {1'b0, phase_lead} >= {1'b0, trefi};
  assign lead_two    = {1'b0, phase_lead} >= trefi_twice;
  assign close_d     = tick ? lead_two : lead_one;

  // a tREFI shorter than the step cannot give more than one interval a cycle
  always_comb begin
    phase_d = phase_q;
    if (!enable_i) begin
      phase_d = '0;
    end else if (running) begin
      if (!past_two[PHASE_W]) phase_d = (PHASE_W - 1)'(trefi - 1'b1);
      else if (!past_one[PHASE_W]) phase_d = (PHASE_W - 1)'(past_one);
      else phase_d = (PHASE_W - 1)'(phase_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      close_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      close_q <= running ? close_d : close_q;
    end
  end

  // limits
  logic     [POSTPONE_W-1:0] postpone_floor;
  balance_t                  pullin;
  limit_t                    allowance_less_round;
  limit_t                    all_bank_limit;

  assign postpone_floor = (cfg_i.postpone_max == '0) ? POSTPONE_W'(1) : cfg_i.postpone_max;
  assign pullin = balance_t'({1'b0, cfg_i.pullin_max});
  assign allowance_less_round = limit_t'({1'b0, postpone_floor - 1'b1}) << BANK_W;
  assign all_bank_limit = allowance_less_round + limit_t'(1);

  // per-bank refresh in use: requested, and the bank interval long enough to force a REFpb in
  logic     [PHASE_W-1:0] per_bank_floor;
  logic                   per_bank_fits;
  logic                   per_bank_wanted;
  logic                   per_bank_q;
  logic                   per_bank_d;
  logic                   leave_per_bank;
  logic                   enter_per_bank;
  logic                   switch_wait;
  balance_t               balance_q;
  logic     [  SHIFT_W:0] interval_shift;

  assign interval_shift = (SHIFT_W + 1)'(BANK_W) + (SHIFT_W + 1)'(shift_q);
  assign per_bank_floor = PHASE_W'((postpone_floor == POSTPONE_W'(1)) ? REFPB_MIN_INTERVAL_NO_POSTPONE :
                                                                REFPB_MIN_INTERVAL) << interval_shift;
  assign per_bank_fits = trefi >= per_bank_floor;
  assign per_bank_wanted = cfg_i.per_bank && per_bank_fits;
  assign leave_per_bank = running && per_bank_q && !per_bank_wanted;
  // the switch waits until the balance is below the per-bank limit, because at the limit the
  // next interval would pass it before a REFpb could be issued
  assign switch_wait = !per_bank_q && per_bank_wanted &&
      balance_q >= balance_t'({1'b0, postpone_floor});
  assign enter_per_bank = running && !per_bank_q && per_bank_wanted && !switch_wait && !ref_busy_i;
  assign per_bank_d = (per_bank_q && !leave_per_bank) || enter_per_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      per_bank_q <= 1'b0;
    end else begin
      per_bank_q <= per_bank_d;
    end
  end

  // per-bank round, and how many of its banks are done
  logic [NUM_BANKS-1:0] round_q;
  logic [  CLAIM_W-1:0] round_done_q;
  logic [  CLAIM_W-1:0] round_done_d;
  logic [  CLAIM_W-1:0] round_banks;
  logic [NUM_BANKS-1:0] granted_mask;
  logic                 round_complete;
  logic                 refpb_granted;
  logic                 refpb_in_round;
  logic                 ref_granted;

  // A REFpb chosen in the cycle per-bank refresh is left is granted in all-bank refresh. It
  // belongs to the round that the balance has just taken back, so it pays nothing and the new
  // round stays full.
  assign refpb_in_round = refpb_granted && per_bank_q;
  assign round_complete = (round_q & ~granted_mask) == '0;

  always_comb begin
    round_banks = round_done_q;
    if (refpb_in_round) round_banks = round_complete ? '0 : round_done_q + 1'b1;
    round_done_d = leave_per_bank ? '0 : round_banks;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q      <= '1;
      round_done_q <= '0;
    end else begin
      round_done_q <= round_done_d;
      if (leave_per_bank) begin
        round_q <= '1;
      end else if (refpb_in_round) begin
        round_q <= round_complete ? '1 : (round_q & ~granted_mask);
      end
    end
  end

  // balance in bank intervals: owed (positive) or pulled in (negative); both outcomes of the
  // interval compare are clamped, and the late compare only selects
  typedef logic signed [BALANCE_W+2:0] sum_t;

  sum_t     balance_base;
  sum_t     balance_floor;
  sum_t     clamp_still;
  sum_t     clamp_tick;
  sum_t     balance_clamp;
  balance_t balance_still;
  balance_t balance_tick;
  balance_t balance_d;
  logic     refresh_granted;

  function automatic sum_t clamp_of(sum_t sum, sum_t floor);
    return (sum < floor) ? floor - sum : '0;
  endfunction

  function automatic balance_t limit_balance(sum_t sum, sum_t floor);
    sum_t limited;
    limited = (sum < floor) ? floor : sum;
    if (limited > sum_t'(BALANCE_MAX)) limited = sum_t'(BALANCE_MAX);
    return BALANCE_W'(limited);
  endfunction

  always_comb begin
    balance_base = sum_t'(balance_q) - $signed(sum_t'(refpb_in_round));
    if (ref_granted) balance_base = balance_base - sum_t'(NUM_BANKS);

    // leaving per-bank refresh gives up the banks already refreshed in the round
    if (leave_per_bank) balance_base = balance_base + $signed(sum_t'(round_banks));

    balance_floor = per_bank_d ? -sum_t'(pullin) : sum_t'(1) - ((sum_t'(pullin) + sum_t'(1)) << BANK_W);
    clamp_still = clamp_of(balance_base, balance_floor);
    clamp_tick = clamp_of(balance_base + sum_t'(1), balance_floor);
    balance_still = limit_balance(balance_base, balance_floor);
    balance_tick = limit_balance(balance_base + sum_t'(1), balance_floor);
    balance_clamp = tick ? clamp_tick : clamp_still;
    balance_d = tick ? balance_tick : balance_still;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_d;
    end
  end

  // lowest reach of a refresh in this epoch and the last, raised by credit given up since; the
  // reach and the credit are registered first and the limit follows the reaches, so a refresh
  // lowers the limit two cycles after it has paid for itself, and a raise comes late
  logic   [EPOCH_W-1:0] epoch_q;
  logic                 epoch_end;
  logic                 record_q;
  limit_t               reach;
  limit_t               reach_q;
  limit_t               clamp_q;
  limit_t               low_cur_q;
  limit_t               low_prev_q;
  limit_t               low_cur_d;
  limit_t               low_prev_d;
  limit_t               low_seen;
  limit_t               ceiling_d;
  limit_t               base_d;
  limit_t               limit_q;

  function automatic limit_t raise_low(limit_t low, limit_t amount);
    limit_t raised;
    raised = low + amount;
    return (low == limit_t'(LOW_NONE) || raised > limit_t'(LOW_NONE)) ? limit_t'(LOW_NONE) : raised;
  endfunction

  assign refresh_granted = refpb_granted || ref_granted;
  assign epoch_end = tick && epoch_q == '1;

  always_comb begin
    reach = limit_t'(balance_q) + (per_bank_q ? limit_t'(round_done_q) : '0);
    if (ref_granted && per_bank_q && round_done_q != '0) reach = reach - limit_t'(NUM_BANKS);
  end

  always_comb begin
    low_seen   = (record_q && reach_q < low_cur_q) ? reach_q : low_cur_q;
    low_seen   = raise_low(low_seen, clamp_q);
    low_prev_d = raise_low(low_prev_q, clamp_q);
    low_cur_d  = low_seen;
    if (epoch_end) begin
      low_prev_d = low_seen;
      low_cur_d  = limit_t'(LOW_NONE);
    end
    ceiling_d = ((low_cur_q < low_prev_q) ? low_cur_q : low_prev_q) + allowance_less_round;
    base_d    = per_bank_d ? limit_t'({1'b0, postpone_floor}) : all_bank_limit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q    <= '0;
      record_q   <= 1'b0;
      reach_q    <= '0;
      clamp_q    <= '0;
      low_cur_q  <= limit_t'(LOW_NONE);
      low_prev_q <= limit_t'(LOW_NONE);
      limit_q    <= limit_t'(1);
    end else begin
      if (tick) epoch_q <= epoch_q + 1'b1;
      record_q   <= refresh_granted;
      reach_q    <= reach;
      clamp_q    <= limit_t'(balance_clamp);
      low_cur_q  <= low_cur_d;
      low_prev_q <= low_prev_d;
      limit_q    <= (ceiling_d < base_d) ? ceiling_d : base_d;
    end
  end

  // urgent at the limit, or one short of it when the next interval ends within 16 cycles; one
  // short, the banks are closed ahead but the refresh itself waits until it is due
  logic   urgent;
  logic   at_limit;
  logic   near_limit;
  logic   owed;
  logic   idle;
  logic   pull_ok;
  logic   refresh_due;
  limit_t balance_wide;

  assign balance_wide = limit_t'(balance_q);
  assign at_limit = balance_wide >= limit_q;
  assign near_limit = balance_wide + 1'b1 == limit_q && close_q;
  assign urgent = at_limit || near_limit;

  assign owed = balance_q > 0;
  // weak-row entries keep the channel from idle, because a run of owed and pulled-in REFs
  // started for an empty host queue would hold their ACTs for several tRFC
  assign idle = queued_any_i == '0 && !weak_pending_i;
  assign pull_ok = idle && (per_bank_q ? balance_q > -pullin :
      balance_wide > -(limit_t'(pullin) << BANK_W));
  assign refresh_due = owed || pull_ok || at_limit;

  // Once urgent in all-bank refresh, REFs are paid down to two below the limit before host
  // ACTs run again, because at 16X only about a quarter of each interval is left beside tRFC,
  // and a host row opened after each REF would hold the next one for tRAS.
  logic   paying_q;
  logic   paying_d;
  limit_t release_level;

  assign release_level = limit_q - limit_t'(PAY_DOWN_REFS * NUM_BANKS);
  assign paying_d = running && !per_bank_d &&
      (urgent || (paying_q && owed && balance_wide > release_level));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paying_q <= 1'b0;
    end else begin
      paying_q <= paying_d;
    end
  end

  // all-bank refresh: for the mode, or once for a commit in per-bank mode
  logic all_bank_want;
  logic all_bank_due;
  logic per_bank_want;

  assign all_bank_want = running && !ref_busy_i && (per_bank_q ? commit_pending_q :
      (urgent || paying_q || ((owed || pull_ok) && idle) || (switch_wait && owed)));
  assign all_bank_due = per_bank_q || refresh_due;
  assign per_bank_want = running && per_bank_q && !commit_pending_q && (urgent || owed || pull_ok);

  // claimed banks
  logic [NUM_BANKS-1:0] claim_q;
  logic [NUM_BANKS-1:0] claim_drop;
  logic [NUM_BANKS-1:0] claim_live;
  logic                 claim_full;

  function automatic logic [BANK_W-1:0] first_bank(logic [NUM_BANKS-1:0] mask);
    logic [BANK_W-1:0] bank;
    bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) bank = BANK_W'(b);
    end
    return bank;
  endfunction

  // a bank that gains hits is given up unless refresh is urgent
  assign claim_drop = urgent ? '0 : (claim_q & bank_open_i & queued_hits_i);
  assign claim_live = claim_q & ~claim_drop;

  // urgent refresh claims more banks, so that some precharge while another refreshes
  logic [CLAIM_W-1:0] claim_count;

  always_comb begin
    claim_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) claim_count = claim_count + CLAIM_W'(claim_q[b]);
  end

  assign claim_full = urgent ? claim_count >= CLAIM_W'(URGENT_CLAIMS) : claim_q != '0;

  // candidate tiers, best first: idle and closed, idle, closed without hits, without hits, any
  logic [    TIERS-1:0][NUM_BANKS-1:0] tier;
  logic [NUM_BANKS-1:0]                eligible;
  logic [    TIERS-1:0]                tier_found;
  logic                                pick_valid;
  logic [NUM_BANKS-1:0]                pick_mask;

  assign eligible = round_q & ~refpb_busy_i & ~claim_q;

  always_comb begin
    tier[0]   = eligible & ~queued_any_i & ~bank_open_i;
    tier[1]   = eligible & ~queued_any_i;
    tier[2]   = eligible & ~queued_hits_i & ~bank_open_i;
    tier[3]   = eligible & ~queued_hits_i;
    tier[4]   = urgent ? eligible : '0;
    pick_mask = '0;
    for (int t = TIERS - 1; t >= 0; t--) begin
      tier_found[t] = tier[t] != '0;
      if (tier_found[t]) pick_mask = NUM_BANKS'(lowest_onehot(LOWEST_W'(tier[t])));
    end
    pick_valid = tier_found != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else if (!per_bank_want) begin
      claim_q <= '0;
    end else begin
      claim_q <= (claim_live & ~granted_mask) | ((pick_valid && !claim_full) ? pick_mask : '0);
    end
  end

  // next request, chosen from this cycle's readiness and presented from a register
  logic    [NUM_BANKS-1:0] refpb_ready;
  logic    [NUM_BANKS-1:0] pre_ready;
  row_op_e                 next_op;
  logic    [   BANK_W-1:0] next_bank;
  row_op_e                 req_op_q;
  logic    [   BANK_W-1:0] req_bank_q;

  // a REFpb is chosen on the bank's own state and shown while the channel allows it, so that it
  // is already waiting when tFAW or tRRD opens and does not lose every slot to host ACTs
  assign refpb_ready = claim_live & bank_idle_i;
  assign pre_ready   = claim_live & bank_open_i & pre_ok_i;

  always_comb begin
    next_op   = ROW_NOP;
    next_bank = '0;
    if (all_bank_want) begin
      if (bank_open_i != '0) next_op = ROW_PREA;
      else if (all_bank_due) next_op = ROW_REF;
    end else if (per_bank_want) begin
      if (refpb_ready != '0 && refresh_due) begin
        next_op   = ROW_REFPB;
        next_bank = first_bank(refpb_ready);
      end else if (pre_ready != '0) begin
        next_op   = ROW_PRE;
        next_bank = first_bank(pre_ready);
      end
    end
  end

  // The grant comes from the scheduler's register and names the request shown in the previous
  // cycle, which is kept beside it. A granted request is not repeated from the register, and
  // the tracker's mask for the command in flight keeps the request shown meanwhile from being
  // granted again.
  row_op_e              shown_op_q;
  logic    [BANK_W-1:0] shown_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_op_q     <= ROW_NOP;
      req_bank_q   <= '0;
      shown_op_q   <= ROW_NOP;
      shown_bank_q <= '0;
    end else begin
      req_op_q     <= req_gnt_i ? ROW_NOP : next_op;
      req_bank_q   <= next_bank;
      shown_op_q   <= req_valid_o ? req_op_q : ROW_NOP;
      shown_bank_q <= req_bank_q;
    end
  end

  // The hold is built from the claim register and registered wants, to keep the queue
  // summaries off the scheduler's row pick. A new claim still holds its bank at once,
  // because it is only made while per-bank refresh is wanted. An all-bank hold starts
  // and every hold ends a cycle late, and a claim given up for hits is still held in
  // that cycle, while its bank is open.
  logic all_bank_want_q;
  logic per_bank_want_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_bank_want_q <= 1'b0;
      per_bank_want_q <= 1'b0;
    end else begin
      all_bank_want_q <= all_bank_want;
      per_bank_want_q <= per_bank_want;
    end
  end

  // the registered request still has to be wanted and legal in the cycle it is shown
  always_comb begin
    req_cmd_o = '{op: req_op_q, bank: MAX_BANK_W'(req_bank_q), row: '0, par: 1'b0};
    hold_o    = '0;
    if (running && (all_bank_want_q || paying_q)) hold_o = '1;
    else if (running && per_bank_want_q) hold_o = claim_q;
    case (req_op_q)
      ROW_PREA: req_valid_o = all_bank_want && prea_ok_i;
      ROW_REF: req_valid_o = all_bank_want && all_bank_due && ref_ok_i;
      ROW_PRE: req_valid_o = per_bank_want && claim_live[req_bank_q] && pre_ok_i[req_bank_q];
      ROW_REFPB:
      req_valid_o = per_bank_want && refresh_due && claim_live[req_bank_q] && refpb_ok_i[req_bank_q];
      default: req_valid_o = 1'b0;
    endcase
  end

  // urgent stays up while the request waits, so the scheduler can stop column commands to held
  // banks; otherwise a stream of reads keeps tRTP from ever being met
  assign req_urgent_o  = (urgent || paying_q) && (all_bank_want || per_bank_want);

  // the power unit needs urgency also where the tracker allows no refresh, in power-down and
  // while a refresh runs
  assign urgent_o      = running && urgent;
  assign refpb_granted = req_gnt_i && shown_op_q == ROW_REFPB;
  assign ref_granted   = req_gnt_i && shown_op_q == ROW_REF;
  assign granted_mask  = refpb_granted ? NUM_BANKS'(1) << shown_bank_q : '0;

  // status counters, all saturating
  logic [COUNT16_W-1:0] ext_count_q;
  logic [COUNT16_W-1:0] ext_max_q;
  logic [COUNT16_W-1:0] timeout_count_q;
  logic [COUNT32_W-1:0] ref_count_q;
  logic                 refresh_chosen;

  assign refresh_chosen = row_cmd_i.op == ROW_REF || row_cmd_i.op == ROW_REFPB;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_count_q     <= '0;
      ext_max_q       <= '0;
      timeout_count_q <= '0;
      ref_count_q     <= '0;
    end else begin
      if (busy_ext_valid_i && ext_count_q != '1) ext_count_q <= ext_count_q + 1'b1;
      if (busy_ext_valid_i && busy_ext_cycles_i > ext_max_q) ext_max_q <= busy_ext_cycles_i;
      if (busy_timeout_i && timeout_count_q != '1) timeout_count_q <= timeout_count_q + 1'b1;
      if (refresh_chosen && ref_count_q != '1) ref_count_q <= ref_count_q + 1'b1;
    end
  end

  // owed and pulled-in counts in commands of the mode in use
  balance_t commands;
  balance_t commands_abs;

  assign commands = per_bank_q ? balance_q :
      balance_t'((limit_t'(balance_q) + limit_t'(NUM_BANKS - 1)) >>> BANK_W);
  assign commands_abs = (commands < 0) ? -commands : commands;

  always_comb begin
    status_o = '0;
    status_o.owed = (commands > 0) ? ((commands_abs > 31) ? 5'd31 : 5'(commands_abs)) : '0;
    status_o.pulled_in = (commands < 0) ? ((commands_abs > 31) ? 5'd31 : 5'(commands_abs)) : '0;
    status_o.rate_shift = shift;
    status_o.busy_ext_count = ext_count_q;
    status_o.busy_ext_max = ext_max_q;
    status_o.busy_timeout_count = timeout_count_q;
    status_o.ref_count = ref_count_q;
  end

  logic unused_fields;
  assign unused_fields = ^{row_cmd_i.bank, row_cmd_i.row, row_cmd_i.par, cfg_i.temp_stable,
                           cfg_i.busy_limit};

  // The owed count never grows past the limit, or past one at a limit of zero. A lowered limit
  // or a switch to all-bank refresh can leave the count at the limit while a refresh runs, and
  // the next interval then passes it, so from there the count is only worked off until the
  // balance is below the urgent point again. A refresh that busy keeps running past the slack
  // of the interval lets the count pass the limit in the same way, and so does a parity recovery,
  // which stops scheduling for longer than the slack of a bank interval at 4X.
  logic                  owed_within;
  logic                  recovering_q;
  logic [POSTPONE_W-1:0] postpone_q;
  logic                  lowered;
  logic                  owed_steady;
  logic                  refresh_running;

  assign owed_within = commands <= balance_t'({1'b0, postpone_floor});
  assign refresh_running = ref_busy_i || refpb_busy_i != '0;
  assign lowered = cfg_i.postpone_max < postpone_q;
  assign owed_steady = owed_within && !recovering_q && !lowered && !leave_per_bank &&
      !parity_recovery_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      postpone_q <= '0;
    end else begin
      postpone_q <= cfg_i.postpone_max;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovering_q <= 1'b0;
    end else if (!owed_within || lowered || leave_per_bank || refresh_running || parity_recovery_i) begin
      recovering_q <= 1'b1;
    end else if (!at_limit) begin
      recovering_q <= 1'b0;
    end
  end

  `BHM_ASSERT(OwedWithinLimit, owed_steady ##1 $stable(cfg_i.postpone_max) |-> owed_within)
  `BHM_ASSERT(GrantNeedsRequest, req_gnt_i |-> shown_op_q != ROW_NOP)
  `BHM_ASSERT(
      GrantMatchesChoice,
      req_gnt_i |-> row_cmd_i.op == shown_op_q && row_cmd_i.bank[BANK_W-1:0] == shown_bank_q)
  `BHM_ASSERT(RequestParityZero, req_cmd_o.par == 1'b0)
  `BHM_ASSERT(ClaimInRound, (claim_q & ~round_q) == '0)
  `BHM_ASSERT(ClaimsBounded, claim_count <= CLAIM_W'(URGENT_CLAIMS))
  `BHM_ASSERT(RefpbOnlyClaimed, refpb_granted |-> (granted_mask & claim_live) == granted_mask)
  `BHM_ASSERT(NoRequestWhenStopped, !running |-> !req_valid_o && hold_o == '0)
  `BHM_ASSERT(StillInSelfRefresh,
              self_refresh_i |-> !tick && !refresh_granted && !leave_per_bank && !enter_per_bank)
  `BHM_ASSERT(RoundNotEmpty, round_q != '0)
  `BHM_ASSERT(RoundCount, round_done_q == CLAIM_W'(NUM_BANKS - $countones(round_q)))
  `BHM_ASSERT(RoundFullInAllBank, !per_bank_q |-> round_q == '1)
  `BHM_ASSERT(RefpbLateOnlyAfterLeave, refpb_granted && !per_bank_q |-> $past(leave_per_bank))
  `BHM_ASSERT(PullInWithinLimit, $stable(cfg_i.pullin_max) |-> commands >= -pullin)
  `BHM_ASSERT_KNOWN(GrantKnown, req_gnt_i)
  `BHM_COVER(UrgentWithNothingOwed, urgent_o && !owed)
  `BHM_COVER(OwedPastLimitInRecovery, parity_recovery_i && !owed_within)

endmodule
