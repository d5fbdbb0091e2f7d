`include "bhm_assert.svh"

module bhm_replay_check
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS = 16,
    parameter  int unsigned ROW_BITS  = 14,
    localparam int unsigned BANK_W    = $clog2(NUM_BANKS),

    // counts of cycles, wide enough for the buffer and a few recoveries
    localparam int unsigned COUNT_W = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input row_cmd_t          pin_row_i,
    input col_issue_t        pin_col_i,
    input logic              pin_entry_i,
    input logic              active_o,
    input logic              issue_o,
    input logic              issue_replay_o,
    input row_cmd_t          row_cmd_o,
    input col_issue_t        col_issue_o,
    input logic              ack_valid_o,
    input row_cmd_t          ack_row_o,
    input col_issue_t        ack_col_o,
    input logic       [15:0] replay_count_o,

    // follow the next original cycle when none is followed
    input logic track_i
);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic is_exit(row_op_e op);
    return op == ROW_PDX || op == ROW_SRX;
  endfunction

  // The recovery count steps in the cycle after an error report, which is early enough,
  // because neither an acknowledgement nor a command follows the report in its own cycle.
  logic [15:0] replay_count_q;
  logic        error;

  assign error = replay_count_o != replay_count_q;

  // original cycles written and acknowledged since reset
  count_t                               pushed_q;
  count_t                               acked_q;
  count_t                               acked_at_error_q;
  count_t                               replays_q;
  logic                                 recovering_q;
  logic                                 active_q;

  // device state as the acknowledged cycles leave it
  logic   [NUM_BANKS-1:0]               acked_open_q;
  logic   [NUM_BANKS-1:0][ROW_BITS-1:0] acked_row_q;
  logic   [   BANK_W-1:0]               ack_row_bank;
  logic   [   BANK_W-1:0]               ack_col_bank;

  assign ack_row_bank = ack_row_o.bank[BANK_W-1:0];
  assign ack_col_bank = ack_col_o.bank[BANK_W-1:0];

  // recovery commands ahead of the replay
  logic                 recovery;
  logic                 replay;
  logic                 resumed;
  logic                 prea_sent_q;
  logic                 resumed_q;
  logic [NUM_BANKS-1:0] reopen_q;
  logic [   BANK_W-1:0] issue_bank;

  assign recovery   = issue_o && !issue_replay_o;
  assign replay     = issue_o && issue_replay_o;
  assign resumed    = replay && !is_exit(row_cmd_o.op);
  assign issue_bank = row_cmd_o.bank[BANK_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_count_q   <= '0;
      pushed_q         <= '0;
      acked_q          <= '0;
      acked_at_error_q <= '0;
      replays_q        <= '0;
      recovering_q     <= 1'b0;
      active_q         <= 1'b0;
      acked_open_q     <= '0;
      acked_row_q      <= '0;
      prea_sent_q      <= 1'b0;
      resumed_q        <= 1'b0;
      reopen_q         <= '0;
    end else begin
      replay_count_q <= replay_count_o;
      pushed_q       <= pushed_q + count_t'(pin_entry_i);
      acked_q        <= acked_q + count_t'(ack_valid_o);
      active_q       <= active_o;

      if (ack_valid_o) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (ack_row_o.op == ROW_PREA || (ack_row_o.op == ROW_PRE && ack_row_bank == BANK_W'(b)))
            acked_open_q[b] <= 1'b0;
          if (ack_row_o.op == ROW_ACT && ack_row_bank == BANK_W'(b)) begin
            acked_open_q[b] <= 1'b1;
            acked_row_q[b]  <= ack_row_o.row[ROW_BITS-1:0];
          end
          if ((ack_col_o.op == COL_RDA || ack_col_o.op == COL_WRA) && ack_col_bank == BANK_W'(b))
            acked_open_q[b] <= 1'b0;
        end
      end

      if (error) begin
        acked_at_error_q <= acked_q + count_t'(ack_valid_o);
        replays_q        <= count_t'(replay);
        recovering_q     <= 1'b1;
        prea_sent_q      <= 1'b0;
        resumed_q        <= 1'b0;
        reopen_q         <= '0;
      end else begin
        replays_q <= replays_q + count_t'(replay);
        if (recovery && row_cmd_o.op == ROW_PREA) begin
          prea_sent_q <= 1'b1;
          reopen_q    <= acked_open_q;
        end
        if (recovery && row_cmd_o.op == ROW_ACT) reopen_q[issue_bank] <= 1'b0;
        if (resumed) resumed_q <= 1'b1;
        if (active_q && !active_o) recovering_q <= 1'b0;
      end
    end
  end

  // followed original cycle, and whether it waits for its replay in this recovery
  logic       tracking_q;
  logic       tracking_d;
  row_cmd_t   row_q;
  row_cmd_t   row_d;
  col_issue_t col_q;
  col_issue_t col_d;
  count_t     ahead_q;
  count_t     ahead_d;
  logic       waiting_q;
  logic       waiting_d;
  count_t     replay_ahead_q;
  count_t     replay_ahead_d;
  logic       followed_ack;
  logic       followed_replay;

  assign followed_ack    = tracking_q && ack_valid_o && ahead_q == '0;
  assign followed_replay = tracking_q && waiting_q && replay && replay_ahead_q == '0 && !error;

  always_comb begin
    tracking_d     = tracking_q;
    row_d          = row_q;
    col_d          = col_q;
    ahead_d        = ahead_q;
    waiting_d      = waiting_q;
    replay_ahead_d = replay_ahead_q;
    if (tracking_q) begin
      if (followed_ack) tracking_d = 1'b0;
      else if (ack_valid_o) ahead_d = ahead_q - 1'b1;
      if (error) begin
        waiting_d      = 1'b1;
        replay_ahead_d = ahead_q;
      end else if (waiting_q && replay) begin
        if (replay_ahead_q == '0) waiting_d = 1'b0;
        else replay_ahead_d = replay_ahead_q - 1'b1;
      end
    end else if (track_i && pin_entry_i) begin
      tracking_d     = 1'b1;
      row_d          = pin_row_i;
      col_d          = pin_col_i;
      ahead_d        = pushed_q - acked_q - count_t'(ack_valid_o);
      waiting_d      = recovering_q || error;
      replay_ahead_d = ahead_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q     <= 1'b0;
      row_q          <= '0;
      col_q          <= '0;
      ahead_q        <= '0;
      waiting_q      <= 1'b0;
      replay_ahead_q <= '0;
    end else begin
      tracking_q     <= tracking_d;
      row_q          <= row_d;
      col_q          <= col_d;
      ahead_q        <= ahead_d;
      waiting_q      <= waiting_d;
      replay_ahead_q <= replay_ahead_d;
    end
  end

  // a forward whose data was already taken is replayed without its column command
  logic row_match;
  logic col_match;
  logic ack_col_match;

  assign row_match = row_cmd_o == row_q;
  assign col_match = (col_q.op == COL_NOP) ? col_issue_o.op == COL_NOP :
      (col_issue_o == col_q || (col_q.op == COL_FWD && col_issue_o == '0));
  assign ack_col_match = (col_q.op == COL_NOP) ? ack_col_o.op == COL_NOP :
      (ack_col_o == col_q || (col_q.op == COL_FWD && ack_col_o == '0));

  // cycles leave the buffer in order, once each
  `BHM_ASSERT(ReplayAckInOrder, !followed_ack || (ack_row_o == row_q && ack_col_match))
  `BHM_ASSERT(ReplayAckHeld, !ack_valid_o || pushed_q != acked_q)

  // after an error the unacknowledged cycles are replayed from the oldest, in order, and
  // no acknowledged cycle is sent again
  `BHM_ASSERT(ReplayOnlyUnacked, !replay || error || replays_q < pushed_q - acked_at_error_q)
  `BHM_ASSERT(ReplayFollowed, !followed_replay || (row_match && col_match))
  `BHM_ASSERT(
      ReplayAll,
      !(recovering_q && active_q && !active_o && !error) || replays_q == pushed_q - acked_at_error_q)
  `BHM_ASSERT(ReplayNotIdle, !(issue_o && !active_o))

  // PREA and the reopening ACTs go out before the first replayed cycle that is not an exit
  // from power-down or self-refresh, and none after it
  `BHM_ASSERT(ReplayAfterPrea, !resumed || error || prea_sent_q)
  `BHM_ASSERT(ReplayAfterReopen, !resumed || error || reopen_q == '0)
  `BHM_ASSERT(ReplayNoPreaLate, !(recovery && resumed_q && !error))
  `BHM_ASSERT(
      ReopenAckedRow,
      !(recovery && row_cmd_o.op == ROW_ACT) || (acked_open_q[issue_bank] && row_cmd_o.row == MAX_ROW_W'(acked_row_q[issue_bank])))

endmodule
