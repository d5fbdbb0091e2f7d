`include "bhm_assert.svh"

module bhm_replay
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14,
    parameter int unsigned SKIP_W    = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [3:0] par_lat_i,

    // row command chosen this cycle, after the command mux
    input row_op_e chosen_op_i,

    // cycle on the pins
    input row_cmd_t   pin_row_i,
    input col_issue_t pin_col_i,
    input logic       pin_entry_i,
    input logic       pin_replay_i,
    input logic       pin_clear_i,

    // launch, alignment and output stages hold no command
    input logic pipe_empty_i,

    // registered parity report
    input logic par_err_i,

    // tracker readiness and read credits
    input logic [NUM_BANKS-1:0] act_ok_i,
    input logic [NUM_BANKS-1:0] pre_ok_i,
    input logic [NUM_BANKS-1:0] rd_ok_i,
    input logic [NUM_BANKS-1:0] wr_ok_i,
    input logic [NUM_BANKS-1:0] refpb_ok_i,
    input logic                 prea_ok_i,
    input logic                 ref_ok_i,
    input logic                 mrs_ok_i,
    input logic                 pde_ok_i,
    input logic                 pdx_ok_i,
    input logic                 sre_ok_i,
    input logic                 srx_ok_i,
    input logic                 rd_credit_ok_i,
    input logic                 fwd_credit_ok_i,

    // read tags dropped at the clear whose forwarded data had already been taken
    input logic [SKIP_W-1:0] skip_i,

    // recovery and replay commands for the command mux
    output logic       active_o,
    output logic       active_next_o,
    output logic       issue_o,
    output logic       issue_replay_o,
    output row_cmd_t   row_cmd_o,
    output col_issue_t col_issue_o,

    output logic clear_o,
    output logic drop_o,

    // acknowledged cycle
    output logic       ack_valid_o,
    output row_cmd_t   ack_row_o,
    output col_issue_t ack_col_o,

    output logic        unacked_o,
    output logic [15:0] replay_count_o
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = IDX_W + 1;
  localparam int unsigned HIST = 16;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);

  // one error leaves PAR_LAT + 1 reported cycles and four more on their way to the pins
  `BHM_ASSERT_INIT(ReplayDepthCoversLatency, DEPTH >= PAR_LAT_MAX + 5)

  typedef enum logic [2:0] {
    ST_IDLE      = 3'd0,
    ST_DRAIN     = 3'd1,
    ST_EXIT      = 3'd2,
    ST_EXIT_WAIT = 3'd3,
    ST_WAKE      = 3'd4,
    ST_PREA      = 3'd5,
    ST_REOPEN    = 3'd6,
    ST_REPLAY    = 3'd7
  } state_e;

  typedef struct packed {
    row_cmd_t   row;
    col_issue_t col;
  } entry_t;

  typedef struct packed {
    logic live;
    logic entry;
  } hist_t;

  function automatic logic is_tagged(col_op_e op);
    return (op == COL_RD) || (op == COL_RDA) || (op == COL_FWD);
  endfunction

  function automatic logic is_exit(row_op_e op);
    return (op == ROW_PDX) || (op == ROW_SRX);
  endfunction

  // buffer of unacknowledged cycles, oldest at the head
  entry_t [DEPTH-1:0] buf_q;
  logic [IDX_W-1:0] head_q;
  logic [IDX_W-1:0] tail_q;
  logic [IDX_W-1:0] replay_ptr_q;
  logic [IDX_W-1:0] replay_ptr_d;
  logic [COUNT_W-1:0] count_q;

  entry_t head_entry;
  entry_t replay_entry;

  assign head_entry   = buf_q[head_q];
  assign replay_entry = buf_q[replay_ptr_q];

  // parity reports, matched to the pin cycle PAR_LAT + 1 cycles back
  hist_t [HIST-1:0] hist_q;
  hist_t            report;
  logic             listening_q;
  logic             err_live;
  logic             ack;

  assign report      = hist_q[par_lat_i];
  assign err_live    = par_err_i && report.live;
  assign ack         = !par_err_i && report.live && report.entry;
  assign ack_valid_o = ack;
  assign ack_row_o   = head_entry.row;
  assign ack_col_o   = head_entry.col;

  // commands after an error report are ignored until the clear, and earlier cycles
  // can no longer be acknowledged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q      <= '0;
      listening_q <= 1'b1;
    end else begin
      for (int unsigned i = HIST - 1; i > 0; i--) begin
        hist_q[i] <= '{
            live: hist_q[i-1].live && !err_live && !pin_clear_i,
            entry: hist_q[i-1].entry
        };
      end
      hist_q[0] <= '{
          live: listening_q && !err_live && !pin_clear_i,
          entry: pin_entry_i || pin_replay_i
      };
      if (pin_clear_i) listening_q <= 1'b1;
      else if (err_live) listening_q <= 1'b0;
    end
  end

  // device state as the acknowledged commands leave it
  logic [NUM_BANKS-1:0]               acked_open_q;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] acked_row_q;
  logic                               acked_pd_q;
  logic                               acked_sr_q;
  logic [   BANK_W-1:0]               ack_row_bank;
  logic [   BANK_W-1:0]               ack_col_bank;

  assign ack_row_bank = head_entry.row.bank[BANK_W-1:0];
  assign ack_col_bank = head_entry.col.bank[BANK_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_open_q <= '0;
      acked_row_q  <= '0;
      acked_pd_q   <= 1'b0;
      acked_sr_q   <= 1'b0;
    end else if (ack) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (head_entry.row.op == ROW_PREA) acked_open_q[b] <= 1'b0;
        if (head_entry.row.op == ROW_PRE && ack_row_bank == BANK_W'(b)) acked_open_q[b] <= 1'b0;
        if (head_entry.row.op == ROW_ACT && ack_row_bank == BANK_W'(b)) begin
          acked_open_q[b] <= 1'b1;
          acked_row_q[b]  <= head_entry.row.row[ROW_BITS-1:0];
        end
        if ((head_entry.col.op == COL_RDA || head_entry.col.op == COL_WRA) &&
            ack_col_bank == BANK_W'(b)) begin
          acked_open_q[b] <= 1'b0;
        end
      end
      if (head_entry.row.op == ROW_PDE) acked_pd_q <= 1'b1;
      if (head_entry.row.op == ROW_PDX) acked_pd_q <= 1'b0;
      if (head_entry.row.op == ROW_SRE) acked_sr_q <= 1'b1;
      if (head_entry.row.op == ROW_SRX) acked_sr_q <= 1'b0;
    end
  end

  // power state as the tracker sees it, from every chosen command
  logic tracker_pd_q;
  logic tracker_sr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_pd_q <= 1'b0;
      tracker_sr_q <= 1'b0;
    end else begin
      if (chosen_op_i == ROW_PDE) tracker_pd_q <= 1'b1;
      else if (chosen_op_i == ROW_PDX) tracker_pd_q <= 1'b0;
      if (chosen_op_i == ROW_SRE) tracker_sr_q <= 1'b1;
      else if (chosen_op_i == ROW_SRX) tracker_sr_q <= 1'b0;
    end
  end

  // readiness of the entry at the replay pointer
  logic   [BANK_W-1:0] replay_row_bank;
  logic   [BANK_W-1:0] replay_col_bank;
  logic                row_ready;
  logic                col_ready;
  logic   [SKIP_W-1:0] skip_q;
  logic                skip_now;
  entry_t              replay_cmd;

  assign replay_row_bank = replay_entry.row.bank[BANK_W-1:0];
  assign replay_col_bank = replay_entry.col.bank[BANK_W-1:0];
  assign skip_now        = (skip_q != '0) && is_tagged(replay_entry.col.op);

  always_comb begin
    unique case (replay_entry.row.op)
      ROW_ACT:   row_ready = act_ok_i[replay_row_bank];
      ROW_PRE:   row_ready = pre_ok_i[replay_row_bank];
      ROW_PREA:  row_ready = prea_ok_i;
      ROW_REF:   row_ready = ref_ok_i;
      ROW_REFPB: row_ready = refpb_ok_i[replay_row_bank];
      ROW_MRS:   row_ready = mrs_ok_i;
      ROW_PDE:   row_ready = pde_ok_i;
      ROW_PDX:   row_ready = pdx_ok_i;
      ROW_SRE:   row_ready = sre_ok_i;
      ROW_SRX:   row_ready = srx_ok_i;
      default:   row_ready = 1'b1;
    endcase

    if (skip_now) begin
      col_ready = 1'b1;
    end else begin
      unique case (replay_entry.col.op)
        COL_RD, COL_RDA: col_ready = rd_ok_i[replay_col_bank] && rd_credit_ok_i;
        COL_WR, COL_WRA: col_ready = wr_ok_i[replay_col_bank];
        COL_FWD:         col_ready = fwd_credit_ok_i;
        default:         col_ready = 1'b1;
      endcase
    end

    replay_cmd = replay_entry;
    if (skip_now) replay_cmd.col = '0;
  end

  // next bank to reopen
  logic [NUM_BANKS-1:0] reopen_q;
  logic [NUM_BANKS-1:0] reopen_d;
  logic [   BANK_W-1:0] reopen_bank;

  always_comb begin
    reopen_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (reopen_q[b]) reopen_bank = BANK_W'(b);
    end
  end

  // recovery sequence
  state_e     state_q;
  state_e     state_d;
  logic       acked_low;
  logic       tracker_low;
  logic       last_replay;
  logic       issue;
  logic       issue_replay;
  row_cmd_t   issue_row;
  col_issue_t issue_col;

  assign acked_low   = acked_pd_q || acked_sr_q;
  assign tracker_low = tracker_pd_q || tracker_sr_q;
  assign last_replay = (replay_ptr_q + 1'b1) == tail_q;

  always_comb begin
    state_d      = state_q;
    replay_ptr_d = replay_ptr_q;
    reopen_d     = reopen_q;
    issue        = 1'b0;
    issue_replay = 1'b0;
    issue_row    = '0;
    issue_col    = '0;
    clear_o      = 1'b0;
    drop_o       = 1'b0;

    unique case (state_q)
      ST_DRAIN: begin
        // the clear goes out in a cycle without a command, after the last ignored one
        if (pipe_empty_i) begin
          clear_o = 1'b1;
          drop_o  = 1'b1;
          if (acked_low) state_d = (replay_ptr_q == tail_q) ? ST_IDLE : ST_EXIT;
          else if (tracker_low) state_d = ST_WAKE;
          else state_d = ST_PREA;
        end
      end

      // the device is still in power-down or self-refresh, so its exit is replayed
      // and acknowledged before any PREA or ACT
      ST_EXIT: begin
        if (!is_exit(replay_entry.row.op)) begin
          state_d = ST_REPLAY;
        end else if (row_ready) begin
          issue        = 1'b1;
          issue_replay = 1'b1;
          issue_row    = replay_entry.row;
          replay_ptr_d = replay_ptr_q + 1'b1;
          state_d      = ST_EXIT_WAIT;
        end
      end

      ST_EXIT_WAIT: begin
        if (!acked_low) begin
          if (replay_ptr_q == tail_q) state_d = ST_IDLE;
          else if (tracker_low) state_d = ST_WAKE;
          else state_d = ST_PREA;
        end
      end

      // The tracker counted an ignored PDE or SRE. The device ignores an exit outside
      // its low-power state, so one is issued to bring the tracker back.
      ST_WAKE: begin
        if (tracker_pd_q ? pdx_ok_i : srx_ok_i) begin
          issue        = 1'b1;
          issue_row.op = tracker_pd_q ? ROW_PDX : ROW_SRX;
          state_d      = ST_PREA;
        end
      end

      ST_PREA: begin
        if (prea_ok_i) begin
          issue        = 1'b1;
          issue_row.op = ROW_PREA;
          reopen_d     = acked_open_q;
          state_d      = ST_REOPEN;
        end
      end

      ST_REOPEN: begin
        if (reopen_q == '0) begin
          state_d = (replay_ptr_q == tail_q) ? ST_IDLE : ST_REPLAY;
        end else if (act_ok_i[reopen_bank]) begin
          issue                 = 1'b1;
          issue_row.op          = ROW_ACT;
          issue_row.bank        = MAX_BANK_W'(reopen_bank);
          issue_row.row         = MAX_ROW_W'(acked_row_q[reopen_bank]);
          reopen_d[reopen_bank] = 1'b0;
        end
      end

      ST_REPLAY: begin
        if (replay_ptr_q == tail_q) begin
          state_d = ST_IDLE;
        end else if (row_ready && col_ready) begin
          issue        = 1'b1;
          issue_replay = 1'b1;
          issue_row    = replay_cmd.row;
          issue_col    = replay_cmd.col;
          replay_ptr_d = replay_ptr_q + 1'b1;
          if (last_replay) state_d = ST_IDLE;
        end
      end

      default: ;
    endcase

    // a new error restarts recovery from the oldest unacknowledged cycle
    if (err_live) begin
      state_d      = ST_DRAIN;
      replay_ptr_d = head_q;
      reopen_d     = '0;
      issue        = 1'b0;
      issue_replay = 1'b0;
      clear_o      = 1'b0;
      drop_o       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      replay_ptr_q <= '0;
      reopen_q     <= '0;
    end else begin
      state_q      <= state_d;
      replay_ptr_q <= replay_ptr_d;
      reopen_q     <= reopen_d;
    end
  end

  // parity is added at the pins
  always_comb begin
    row_cmd_o   = issue_row;
    col_issue_o = issue_col;
    if (!issue) begin
      row_cmd_o   = '0;
      col_issue_o = '0;
    end
  end

  assign active_o       = state_q != ST_IDLE;
  assign active_next_o  = state_d != ST_IDLE;
  assign issue_o        = issue;
  assign issue_replay_o = issue_replay;

  // forwarded bursts already taken are not sent again
  logic skip_used;

  assign skip_used = (state_q == ST_REPLAY) && issue && skip_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else begin
      skip_q <= skip_q - SKIP_W'(skip_used) + (drop_o ? skip_i : '0);
    end
  end

  // original cycles are written a cycle after the pins and leave at the head when acknowledged
  logic push;

  assign push = pin_entry_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (ack) head_q <= head_q + 1'b1;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(ack);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) buf_q[tail_q] <= '{row: pin_row_i, col: pin_col_i};
    if (skip_used) buf_q[replay_ptr_q].col <= '0;
  end

  assign unacked_o = count_q != '0;

  // recoveries, wrapping
  logic [15:0] replay_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) replay_count_q <= '0;
    else if (err_live) replay_count_q <= replay_count_q + 1'b1;
  end

  assign replay_count_o = replay_count_q;

  `BHM_ASSERT(NoOverflow, push |-> (count_q < COUNT_W'(DEPTH)) || ack)
  `BHM_ASSERT(AckNotEmpty, ack |-> count_q != '0)
  `BHM_ASSERT(
      NoPushInRecovery,
      push |-> !(state_q inside {ST_EXIT, ST_EXIT_WAIT, ST_WAKE, ST_PREA, ST_REOPEN, ST_REPLAY}))
  `BHM_ASSERT(ReplayOnlyHeld, pin_replay_i |-> !pin_entry_i)
  `BHM_ASSERT(SkipOnlyForwards, skip_used |-> replay_entry.col.op == COL_FWD)
  `BHM_ASSERT(ParLatInRange, par_lat_i >= 4'd1 && par_lat_i <= 4'(PAR_LAT_MAX))
  `BHM_ASSERT(ReplayPointerInSet, active_o |-> (replay_ptr_q - head_q) <= (tail_q - head_q))
  `BHM_ASSERT_KNOWN(StateKnown, state_q)

  `BHM_COVER(ErrorInReplay, err_live && state_q == ST_REPLAY)
  `BHM_COVER(ErrorInReopen, err_live && state_q == ST_REOPEN)
  `BHM_COVER(ErrorInDrain, par_err_i && state_q == ST_DRAIN)
  `BHM_COVER(ForwardSkipped, skip_used)
  `BHM_COVER(WakeIssued, state_q == ST_WAKE && issue)

endmodule
