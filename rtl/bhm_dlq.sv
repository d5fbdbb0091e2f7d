`include "bhm_assert.svh"

module bhm_dlq
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14,
    parameter int unsigned DEPTH     = DLQ_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [RET_TIME_W-1:0] window_i,
    input logic [RET_TIME_W-1:0] urgent_i,
    input logic [RET_TIME_W-1:0] soon_i,

    // new weak rows
    input  logic      push_valid_i,
    input  weak_row_t push_row_i,
    output logic      push_ready_o,

    // tracker
    input logic [NUM_BANKS-1:0]               bank_open_i,
    input logic [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_i,
    input logic [NUM_BANKS-1:0]               bank_busy_i,
    input logic [NUM_BANKS-1:0]               bank_ready_i,

    // row commands acknowledged by the PHY
    input row_cmd_t ack_row_cmd_i,

    // row-slot request
    output logic     req_valid_o,
    output row_cmd_t req_cmd_o,
    output logic     req_urgent_o,
    output logic     req_high_o,
    input  logic     req_gnt_i,

    output logic        empty_o,
    output logic        soon_o,
    output logic        missed_o,
    output dlq_status_t status_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;

  // deadlines carry one bit more than the window, so a passed deadline reads as negative slack
  localparam int unsigned STAMP_W = RET_TIME_W + 1;
  localparam int unsigned HIGH_LEVEL = DEPTH / 2;

  // entries, a ring in arrival order
  logic [  DEPTH-1:0]               pending_q;
  logic [  DEPTH-1:0]               pending_d;
  logic [  DEPTH-1:0]               issued_q;
  logic [  DEPTH-1:0]               issued_d;
  logic [  DEPTH-1:0]               missed_q;
  logic [  DEPTH-1:0]               missed_d;
  logic [  DEPTH-1:0][  BANK_W-1:0] bank_q;
  logic [  DEPTH-1:0][ROW_BITS-1:0] row_q;
  logic [  DEPTH-1:0][ STAMP_W-1:0] deadline_q;
  logic [  PTR_W-1:0]               head_q;
  logic [  DEPTH-1:0]               from_head_q;
  logic [  PTR_W-1:0]               head_d;
  logic [  PTR_W-1:0]               tail_q;
  logic [  PTR_W-1:0]               tail_d;
  logic [STAMP_W-1:0]               now_q;
  logic [  PTR_W-1:0]               count;

  assign count = tail_q - head_q;
  // the ring is full when the pointers meet on different laps, which needs no subtract
  assign push_ready_o = !(tail_q[IDX_W-1:0] == head_q[IDX_W-1:0] && tail_q[IDX_W] != head_q[IDX_W]);

  `BHM_ASSERT_INIT(DlqDepthLegal, DEPTH >= 2 && DEPTH <= LOWEST_W && (DEPTH & (DEPTH - 1)) == 0)

  function automatic logic [DEPTH-1:0] lowest(logic [DEPTH-1:0] mask);
    return DEPTH'(lowest_onehot(LOWEST_W'(mask)));
  endfunction

  // first set bit of a mask at or after the head, wrapping around
  function automatic logic [DEPTH-1:0] first_onehot(logic [DEPTH-1:0] mask,
                                                    logic [DEPTH-1:0] from_head);
    logic [DEPTH-1:0] upper;
    upper = mask & from_head;
    return upper != '0 ? lowest(upper) : lowest(mask);
  endfunction

  function automatic logic [IDX_W-1:0] encode(logic [DEPTH-1:0] onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < DEPTH; i++) index = index | (onehot[i] ? IDX_W'(i) : '0);
    return index;
  endfunction

  // retirement by acknowledged activations
  logic                ack_act;
  logic [  BANK_W-1:0] ack_bank;
  logic [ROW_BITS-1:0] ack_row;
  logic [   DEPTH-1:0] retire;

  assign ack_act  = ack_row_cmd_i.op == ROW_ACT;
  assign ack_bank = ack_row_cmd_i.bank[BANK_W-1:0];
  assign ack_row  = ack_row_cmd_i.row[ROW_BITS-1:0];

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      retire[i] = ack_act && bank_q[i] == ack_bank && row_q[i] == ack_row;
    end
  end

  // push; a row that is already open needs no entry
  logic [  BANK_W-1:0] push_bank;
  logic [ROW_BITS-1:0] push_row;
  logic                push_take;
  logic                push_open;
  logic                alloc;
  logic [   IDX_W-1:0] tail_idx;

  assign push_bank = push_row_i.bank[BANK_W-1:0];
  assign push_row  = push_row_i.row[ROW_BITS-1:0];
  assign push_take = push_valid_i && push_ready_o;

  // the open row of every bank is compared with the push, and the push's bank selects last
  logic [NUM_BANKS-1:0] push_row_open;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      push_row_open[b] = bank_open_i[b] && open_row_i[b] == push_row;
    end
  end

  assign push_open = push_row_open[push_bank] ||
      (ack_act && ack_bank == push_bank && ack_row == push_row);
  assign alloc = push_take && !push_open;
  assign tail_idx = tail_q[IDX_W-1:0];

  // request register
  logic                 req_valid_q;
  logic                 req_valid_d;
  logic                 req_urgent_q;
  row_cmd_t             req_cmd_q;
  row_cmd_t             req_cmd_d;
  logic     [IDX_W-1:0] req_idx_q;
  logic                 issue;

  // the grant comes from the scheduler's register and names the request of the previous cycle
  logic                 shown_act_q;
  logic     [IDX_W-1:0] shown_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_act_q <= 1'b0;
      shown_idx_q <= '0;
    end else begin
      shown_act_q <= req_valid_q && req_cmd_q.op == ROW_ACT;
      shown_idx_q <= req_idx_q;
    end
  end

  assign issue = req_gnt_i && shown_act_q;

  // the oldest pending entry frees the ring up to itself a cycle after older entries retire
  logic [  DEPTH-1:0] oldest_pick;
  logic [STAMP_W-1:0] oldest_deadline;
  logic [    IDX_W:0] oldest;
  logic               oldest_wrap;

  assign oldest_pick = first_onehot(pending_q, from_head_q);
  assign oldest      = {pending_q != '0, encode(oldest_pick)};
  assign oldest_wrap = oldest[IDX_W-1:0] < head_q[IDX_W-1:0] ? !head_q[IDX_W] : head_q[IDX_W];

  always_comb begin
    oldest_deadline = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      oldest_deadline = oldest_deadline | (oldest_pick[i] ? deadline_q[i] : '0);
    end
  end

  // The mask of the next head compares each bit's position with the head index, which keeps
  // the borrow chain of a decrement off this path.
  logic [DEPTH-1:0] from_head_d;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      from_head_d[i] = IDX_W'(i) >= head_d[IDX_W-1:0];
    end
  end

  // slack of the oldest pending entry, registered in two steps
  logic                      oldest_valid_q;
  logic        [  IDX_W-1:0] oldest_idx_q;
  logic        [STAMP_W-1:0] oldest_deadline_q;
  logic signed [STAMP_W-1:0] slack;
  logic                      oldest_live;
  logic                      missed_event;
  logic                      urgent_q;
  logic                      soon_q;
  logic                      missed_event_q;

  assign slack = $signed(oldest_deadline_q - now_q);
  assign oldest_live = oldest_valid_q && pending_q[oldest_idx_q];
  assign missed_event = oldest_live && !missed_q[oldest_idx_q] && slack <= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q    <= 1'b0;
      oldest_idx_q      <= '0;
      oldest_deadline_q <= '0;
      urgent_q          <= 1'b0;
      soon_q            <= 1'b0;
      missed_event_q    <= 1'b0;
    end else begin
      oldest_valid_q    <= oldest[IDX_W];
      oldest_idx_q      <= oldest[IDX_W-1:0];
      oldest_deadline_q <= oldest_deadline;
      // the flags hold for the cycle in which the entry they follow retires
      if (oldest_live || !oldest_valid_q) begin
        urgent_q <= oldest_live && slack < $signed({1'b0, urgent_i});
        soon_q   <= oldest_live && slack < $signed({1'b0, soon_i});
      end
      missed_event_q <= missed_event;
    end
  end

  // ring update
  always_comb begin
    pending_d = pending_q & ~retire;
    issued_d  = issued_q;
    missed_d  = missed_q;
    tail_d    = tail_q;
    head_d    = oldest[IDX_W] ? {oldest_wrap, oldest[IDX_W-1:0]} : tail_q;
    if (issue) issued_d[shown_idx_q] = 1'b1;
    if (push_ready_o) begin
      issued_d[tail_idx] = 1'b0;
      missed_d[tail_idx] = 1'b0;
    end
    if (alloc) begin
      pending_d[tail_idx] = 1'b1;
      tail_d              = tail_q + 1'b1;
    end
    if (missed_event) missed_d[oldest_idx_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      issued_q    <= '0;
      missed_q    <= '0;
      head_q      <= '0;
      from_head_q <= '1;
      tail_q      <= '0;
      now_q       <= '0;
    end else begin
      pending_q   <= pending_d;
      issued_q    <= issued_d;
      missed_q    <= missed_d;
      head_q      <= head_d;
      from_head_q <= from_head_d;
      tail_q      <= tail_d;
      now_q       <= now_q + 1'b1;
    end
  end

  // the window is registered to keep the setting's wires off the deadline adder, so a new
  // window applies from the cycle after it is written; the reset value is the register's
  logic [RET_TIME_W-1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_q <= RET_DEFAULT.window;
    else window_q <= window_i;
  end

  // Entry fields need no reset, because an entry is read only while it is pending. The tail
  // slot is free while a push can be taken, and it is written in every such cycle, which keeps
  // the push and the compare with the acknowledged row off the fields' enables.
  always_ff @(posedge clk_i) begin
    if (push_ready_o) begin
      bank_q[tail_idx]     <= push_bank;
      row_q[tail_idx]      <= push_row;
      deadline_q[tail_idx] <= now_q + STAMP_W'(window_q);
    end
  end

  // bank state of every entry, a cycle old; a new entry takes its bank from the push. A bank
  // that a per-bank refresh holds or occupies is neither closed nor free, because it cannot
  // take the ACT for tens of cycles and the offer would keep other banks waiting meanwhile.
  logic [NUM_BANKS-1:0] bank_free;
  logic [NUM_BANKS-1:0] bank_closed;
  logic [DEPTH-1:0] free_q;
  logic [DEPTH-1:0] free_d;
  logic [DEPTH-1:0] closed_q;
  logic [DEPTH-1:0] closed_d;

  assign bank_free   = ~bank_busy_i;
  assign bank_closed = ~bank_open_i & ~bank_busy_i & bank_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push_ready_o && tail_idx == IDX_W'(i)) begin
        free_d[i]   = bank_free[push_bank];
        closed_d[i] = bank_closed[push_bank];
      end else begin
        free_d[i]   = bank_free[bank_q[i]];
        closed_d[i] = bank_closed[bank_q[i]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= '0;
      closed_q <= '0;
    end else begin
      free_q   <= free_d;
      closed_q <= closed_d;
    end
  end

  // offer pick: while urgent the oldest candidate, otherwise the oldest with a closed bank,
  // then the oldest with a bank that refresh leaves alone, then the oldest
  logic [DEPTH-1:0] candidate;
  logic [DEPTH-1:0] candidate_closed;
  logic [DEPTH-1:0] candidate_free;
  logic [DEPTH-1:0] pick_any;
  logic [DEPTH-1:0] pick_closed;
  logic [DEPTH-1:0] pick_free;
  logic [DEPTH-1:0] pick;
  logic             use_closed;
  logic             use_free;

  assign candidate        = pending_q & ~issued_q;
  assign candidate_closed = candidate & closed_q;
  assign candidate_free   = candidate & free_q;
  assign pick_any         = first_onehot(candidate, from_head_q);
  assign pick_closed      = first_onehot(candidate_closed, from_head_q);
  assign pick_free        = first_onehot(candidate_free, from_head_q);
  assign use_closed       = !urgent_q && candidate_closed != '0;
  assign use_free         = !urgent_q && !use_closed && candidate_free != '0;

  always_comb begin
    if (use_closed) pick = pick_closed;
    else if (use_free) pick = pick_free;
    else pick = pick_any;
  end

  // The pick is the oldest candidate exactly when that candidate is of the kind the pick
  // looked for, which keeps the three picks and their select off the flag.
  logic [DEPTH-1:0] oldest_kind;

  always_comb begin
    if (use_closed) oldest_kind = closed_q;
    else if (use_free) oldest_kind = free_q;
    else oldest_kind = '1;
  end

  // offer register ahead of the row decision
  logic                offer_valid_q;
  logic                offer_oldest_q;
  logic [   IDX_W-1:0] offer_idx_q;
  logic [   IDX_W-1:0] offer_idx_d;
  logic [  BANK_W-1:0] offer_bank_q;
  logic [  BANK_W-1:0] offer_bank_d;
  logic [ROW_BITS-1:0] offer_row_q;
  logic [ROW_BITS-1:0] offer_row_d;
  logic                offer_open;
  logic                offer_row_open;

  always_comb begin
    offer_idx_d  = encode(pick);
    offer_bank_d = '0;
    offer_row_d  = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      offer_bank_d = offer_bank_d | (pick[i] ? bank_q[i] : '0);
      offer_row_d  = offer_row_d | (pick[i] ? row_q[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q  <= 1'b0;
      offer_oldest_q <= 1'b0;
      offer_idx_q    <= '0;
      offer_bank_q   <= '0;
      offer_row_q    <= '0;
    end else begin
      offer_valid_q  <= candidate != '0;
      offer_oldest_q <= (pick_any & oldest_kind) != '0;
      offer_idx_q    <= offer_idx_d;
      offer_bank_q   <= offer_bank_d;
      offer_row_q    <= offer_row_d;
    end
  end

  // ACT when the bank is closed, PRE when it is open on another row, nothing when the row is
  // open; a granted request is not shown in the next cycle, because the offer behind it is a
  // cycle old. An offer picked before the queue turned urgent is dropped unless it is the
  // oldest, so that an urgent request always names the oldest candidate.
  assign offer_open     = bank_open_i[offer_bank_q];
  assign offer_row_open = offer_open && open_row_i[offer_bank_q] == offer_row_q;

  always_comb begin
    req_valid_d = offer_valid_q && pending_q[offer_idx_q] && !issued_q[offer_idx_q] &&
        !offer_row_open && !req_gnt_i && (offer_oldest_q || !urgent_q);
    req_cmd_d = '{
        op: offer_open ? ROW_PRE : ROW_ACT,
        bank: MAX_BANK_W'(offer_bank_q),
        row: offer_open ? '0 : MAX_ROW_W'(offer_row_q),
        par: 1'b0
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_urgent_q <= 1'b0;
      req_cmd_q    <= '0;
      req_idx_q    <= '0;
    end else begin
      req_valid_q  <= req_valid_d;
      req_urgent_q <= urgent_q;
      req_cmd_q    <= req_cmd_d;
      req_idx_q    <= offer_idx_q;
    end
  end

  // status
  logic [DLQ_COUNT_W-1:0] peak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) peak_q <= '0;
    else if (DLQ_COUNT_W'(count) > peak_q) peak_q <= DLQ_COUNT_W'(count);
  end

  assign req_valid_o  = req_valid_q;
  assign req_cmd_o    = req_valid_q ? req_cmd_q : '0;
  assign req_urgent_o = req_valid_q && req_urgent_q;
  assign req_high_o   = req_valid_q && count > PTR_W'(HIGH_LEVEL);
  assign empty_o      = count == '0;
  assign soon_o       = soon_q;
  assign missed_o     = missed_event_q;
  assign status_o     = '{count: DLQ_COUNT_W'(count), peak: peak_q};

  logic [BANK_W-1:0] req_bank;
  assign req_bank = req_cmd_q.bank[BANK_W-1:0];

  logic unused_push;
  assign unused_push = ^{push_row_i, ack_row_cmd_i};

  `BHM_ASSERT(CountInRange, count <= PTR_W'(DEPTH))
  `BHM_ASSERT(ReadyMatchesCount, push_ready_o == (count < PTR_W'(DEPTH)))
  `BHM_ASSERT(TailSlotFree, push_ready_o |-> !pending_q[tail_idx])
  `BHM_ASSERT(GrantOnlyRequested, req_gnt_i |-> $past(req_valid_o))
  `BHM_ASSERT(IssuedNotOffered, req_valid_o |-> !issued_q[req_idx_q])
  `BHM_ASSERT(RequestPending, req_valid_o |-> pending_q[req_idx_q] || ($past(retire)
                              & (DEPTH'(1) << req_idx_q)) != '0)
  `BHM_ASSERT(
      RequestNamesEntry,
      req_valid_o |-> req_cmd_o.bank == MAX_BANK_W'(bank_q[req_idx_q]) && (req_cmd_o.op == ROW_PRE || req_cmd_o.row == MAX_ROW_W'(row_q[req_idx_q])))
  `BHM_ASSERT(
      PreNotOwnRow,
      req_valid_o && req_cmd_o.op == ROW_PRE |-> !(bank_open_i[req_bank] && open_row_i[req_bank] == row_q[req_idx_q]))
  `BHM_ASSERT(FromHeadMatches, from_head_q == ~((DEPTH'(1) << head_q[IDX_W-1:0]) - 1'b1))
  `BHM_ASSERT(ClosedPickClosed, use_closed |-> (pick & candidate & closed_q) != '0)
  `BHM_ASSERT_KNOWN(RequestKnown, req_valid_o)
  `BHM_COVER(Full, !push_ready_o)
  `BHM_COVER(Urgent, req_urgent_o)
  `BHM_COVER(Missed, missed_o)

endmodule
