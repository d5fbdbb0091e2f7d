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
    input logic                 prea_ok_i,
    input logic                 ref_ok_i,
    input logic                 ref_busy_i,
    input logic [NUM_BANKS-1:0] refpb_busy_i,

    // queue summaries and the command chosen this cycle
    input logic     [NUM_BANKS-1:0] queued_hits_i,
    input logic     [NUM_BANKS-1:0] queued_any_i,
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

    output ref_status_t status_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned BALANCE_W = 6;
  localparam int unsigned COUNT16_W = 16;
  localparam int unsigned COUNT32_W = 32;
  localparam int unsigned FALLBACK_SHIFT = 2;
  localparam int unsigned TIERS = 5;
  localparam int unsigned URGENT_LEAD = 16;
  localparam int BALANCE_MAX = 2 ** (BALANCE_W - 1) - 1;
  localparam int unsigned URGENT_CLAIMS = 3;
  localparam int unsigned CLAIM_W = $clog2(NUM_BANKS + 1);

  `BHM_ASSERT_INIT(RefreshBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)

  typedef logic signed [BALANCE_W-1:0] balance_t;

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

  // interval of the mode at the current rate
  logic [   SHIFT_W-1:0] shift;
  logic [INTERVAL_W-1:0] base_interval;
  logic [INTERVAL_W-1:0] scaled_interval;
  logic [INTERVAL_W-1:0] interval;
  logic                  per_bank_q;

  assign shift = SHIFT_W'(temp_shift_i) + (fallback_i ? SHIFT_W'(FALLBACK_SHIFT) : '0);
  assign base_interval = cfg_i.per_bank ? (active_q.trefi >> BANK_W) : active_q.trefi;
  assign scaled_interval = base_interval >> shift;
  assign interval = (scaled_interval == '0) ? INTERVAL_W'(1) : scaled_interval;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      per_bank_q <= 1'b0;
    end else begin
      per_bank_q <= cfg_i.per_bank;
    end
  end

  // a mode change restarts the accounting in the new mode's commands
  logic mode_change;
  logic running;

  assign mode_change = per_bank_q != cfg_i.per_bank;
  assign running     = enable_i && !mode_change;

  // one refresh owed per interval; a shorter interval cuts the current one
  logic [INTERVAL_W-1:0] tick_count_q;
  logic                  tick;

  assign tick = running && tick_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (!running) begin
      tick_count_q <= interval;
    end else if (tick_count_q == '0 || tick_count_q >= interval) begin
      tick_count_q <= interval - 1'b1;
    end else begin
      tick_count_q <= tick_count_q - 1'b1;
    end
  end

  // owed (positive) or pulled-in (negative) refreshes
  balance_t balance_q;
  balance_t postpone_limit;
  balance_t pullin_limit;
  logic     urgent;
  logic     owed;
  logic     idle;
  logic     pull_ok;
  logic     own_refresh;
  logic     refpb_granted;
  logic     ref_granted;

  assign postpone_limit = balance_t'({1'b0, cfg_i.postpone_max});
  assign pullin_limit = -balance_t'({1'b0, cfg_i.pullin_max});

  // urgent at the limit, or one short of it when the next tick is close, so that a forced
  // refresh has time to finish before the limit is passed
  assign urgent = balance_q > 0 && (balance_q >= postpone_limit ||
      (balance_q == postpone_limit - 1'b1 && tick_count_q < INTERVAL_W'(URGENT_LEAD)));

  assign owed = balance_q > 0;
  assign idle = queued_any_i == '0;
  assign pull_ok = idle && balance_q > pullin_limit;

  // an all-bank REF in per-bank mode refreshes every bank once, so it pays for a round
  logic signed [BALANCE_W+1:0] balance_next;
  logic signed [BALANCE_W+1:0] round_credit;

  always_comb begin
    balance_next = (BALANCE_W + 2)'(balance_q) + $signed((BALANCE_W + 2)'(tick)) -
        $signed((BALANCE_W + 2)'(own_refresh));
    round_credit = balance_next - $signed((BALANCE_W + 2)'(NUM_BANKS));
    if (cfg_i.per_bank && ref_granted) begin
      balance_next = (round_credit < (BALANCE_W + 2)'(pullin_limit)) ?
          (BALANCE_W + 2)'(pullin_limit) : round_credit;
    end
    if (balance_next > (BALANCE_W + 2)'(BALANCE_MAX)) balance_next = (BALANCE_W + 2)'(BALANCE_MAX);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (!running) begin
      if (mode_change) balance_q <= '0;
    end else begin
      balance_q <= BALANCE_W'(balance_next);
    end
  end

  // all-bank refresh: for the mode, or once for a commit in per-bank mode
  logic all_bank_want;
  logic per_bank_want;

  assign all_bank_want = running && !ref_busy_i &&
      (cfg_i.per_bank ? commit_pending_q : (urgent || ((owed || pull_ok) && idle)));
  assign per_bank_want = running && cfg_i.per_bank && !commit_pending_q && (owed || pull_ok);

  // per-bank round and claimed banks
  logic [NUM_BANKS-1:0] round_q;
  logic [NUM_BANKS-1:0] claim_q;
  logic [NUM_BANKS-1:0] claim_drop;
  logic [NUM_BANKS-1:0] claim_live;
  logic [NUM_BANKS-1:0] granted_mask;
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
      if (tier_found[t]) pick_mask = NUM_BANKS'(1) << first_bank(tier[t]);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '1;
    end else if (mode_change) begin
      round_q <= '1;
    end else if (refpb_granted) begin
      round_q <= ((round_q & ~granted_mask) == '0) ? '1 : (round_q & ~granted_mask);
    end
  end

  // next request, chosen from this cycle's readiness and presented from a register
  logic    [NUM_BANKS-1:0] refpb_ready;
  logic    [NUM_BANKS-1:0] pre_ready;
  row_op_e                 next_op;
  logic    [   BANK_W-1:0] next_bank;
  row_op_e                 req_op_q;
  logic    [   BANK_W-1:0] req_bank_q;

  assign refpb_ready = claim_live & ~bank_open_i & refpb_ok_i;
  assign pre_ready   = claim_live & bank_open_i & pre_ok_i;

  always_comb begin
    next_op   = ROW_NOP;
    next_bank = '0;
    if (all_bank_want) begin
      next_op = (bank_open_i != '0) ? ROW_PREA : ROW_REF;
    end else if (per_bank_want) begin
      if (refpb_ready != '0) begin
        next_op   = ROW_REFPB;
        next_bank = first_bank(refpb_ready);
      end else if (pre_ready != '0) begin
        next_op   = ROW_PRE;
        next_bank = first_bank(pre_ready);
      end
    end
  end

  // a granted request is not repeated from the register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_op_q   <= ROW_NOP;
      req_bank_q <= '0;
    end else begin
      req_op_q   <= req_gnt_i ? ROW_NOP : next_op;
      req_bank_q <= next_bank;
    end
  end

  // the registered request still has to be wanted and legal in the cycle it is shown
  always_comb begin
    req_cmd_o = '{op: req_op_q, bank: MAX_BANK_W'(req_bank_q), row: '0, par: 1'b0};
    hold_o    = all_bank_want ? '1 : (per_bank_want ? claim_live : '0);
    case (req_op_q)
      ROW_PREA:  req_valid_o = all_bank_want && prea_ok_i;
      ROW_REF:   req_valid_o = all_bank_want && ref_ok_i;
      ROW_PRE:   req_valid_o = per_bank_want && claim_live[req_bank_q] && pre_ok_i[req_bank_q];
      ROW_REFPB: req_valid_o = per_bank_want && claim_live[req_bank_q] && refpb_ok_i[req_bank_q];
      default:   req_valid_o = 1'b0;
    endcase
  end

  // urgent stays up while the request waits, so the scheduler can stop column commands to held
  // banks; otherwise a stream of reads keeps tRTP from ever being met
  assign req_urgent_o  = urgent && (all_bank_want || per_bank_want);
  assign refpb_granted = req_gnt_i && req_op_q == ROW_REFPB;
  assign ref_granted   = req_gnt_i && req_op_q == ROW_REF;
  assign own_refresh   = cfg_i.per_bank ? refpb_granted : ref_granted;
  assign granted_mask  = refpb_granted ? NUM_BANKS'(1) << req_bank_q : '0;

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

  always_comb begin
    status_o                    = '0;
    status_o.owed               = (balance_q > 0) ? 5'(balance_q) : '0;
    status_o.pulled_in          = (balance_q < 0) ? 5'(-balance_q) : '0;
    status_o.rate_shift         = shift;
    status_o.busy_ext_count     = ext_count_q;
    status_o.busy_ext_max       = ext_max_q;
    status_o.busy_timeout_count = timeout_count_q;
    status_o.ref_count          = ref_count_q;
  end

  logic unused_fields;
  assign unused_fields = ^{row_cmd_i.bank, row_cmd_i.row, row_cmd_i.par, cfg_i.temp_stable,
                           cfg_i.busy_limit, self_refresh_i};

  // the postponement limit holds at every rate up to 4X; a limit of zero forces one in every interval
  `BHM_ASSERT(
      OwedWithinLimit,
      !fallback_i |-> balance_q <= ((cfg_i.postpone_max == '0) ? balance_t'(1) : postpone_limit))
  `BHM_ASSERT(GrantNeedsRequest, req_gnt_i |-> req_valid_o)
  `BHM_ASSERT(GrantMatchesChoice,
              req_gnt_i |-> row_cmd_i.op == req_cmd_o.op && row_cmd_i.bank == req_cmd_o.bank)
  `BHM_ASSERT(RequestParityZero, req_cmd_o.par == 1'b0)
  `BHM_ASSERT(ClaimInRound, (claim_q & ~round_q) == '0)
  `BHM_ASSERT(ClaimsBounded, claim_count <= CLAIM_W'(URGENT_CLAIMS))
  `BHM_ASSERT(RefpbOnlyClaimed, refpb_granted |-> (granted_mask & claim_live) == granted_mask)
  `BHM_ASSERT(NoRequestWhenDisabled, !enable_i |-> !req_valid_o)
  `BHM_ASSERT(RoundNotEmpty, round_q != '0)
  `BHM_ASSERT_KNOWN(GrantKnown, req_gnt_i)

endmodule
