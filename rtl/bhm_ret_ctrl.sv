`include "bhm_assert.svh"

module bhm_ret_ctrl
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_ret_t        cfg_i,
    input logic            clear_i,
    input logic     [15:0] trefi_i,
    input logic     [ 1:0] temp_shift_i,
    input logic            init_done_i,

    // fallback causes, one-cycle events
    input logic [NUM_PC-1:0] crc_err_i,
    input logic [NUM_PC-1:0] seq_gap_i,
    input logic [NUM_PC-1:0] overflow_i,
    input logic [NUM_PC-1:0] missed_i,
    input logic [NUM_PC-1:0] busy_timeout_i,
    input logic [NUM_PC-1:0] stray_frame_i,
    input logic              wheel_overflow_i,
    input logic              wheel_revolution_i,

    // method in effect, and the mode-register write that tells the base die
    output ret_mode_e       mode_o,
    output logic            rate_boost_o,
    output logic            mrs_valid_o,
    output logic      [7:0] mrs_value_o,
    input  logic            mrs_done_i,

    output ret_status_t status_o,
    output logic        fallback_event_o
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned INC_W = 3;

  typedef enum logic [1:0] {
    CHANGE_IDLE   = 2'd0,
    CHANGE_DRAIN  = 2'd1,
    CHANGE_MRS    = 2'd2,
    CHANGE_SETTLE = 2'd3
  } change_state_e;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INC_W-1:0] inc_t;

  // the clear selects after the adder, to keep the clear input off the carry chain
  function automatic count_t count_add(count_t count, inc_t inc, logic clear);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    if (clear) return count_t'(inc);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  function automatic inc_t ones(logic [NUM_PC-1:0] events);
    inc_t total;
    total = '0;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) total += inc_t'(events[pc]);
    return total;
  endfunction

  // mode change
  change_state_e              state_d;
  change_state_e              state_q;
  ret_mode_e                  mode_d;
  ret_mode_e                  mode_q;
  ret_mode_e                  target_d;
  ret_mode_e                  target_q;
  logic                       change_restart;
  logic                       change_sweep_end;
  logic                       settle_end;

  // fallback
  logic                       fallback_d;
  logic                       fallback_q;
  logic                       fallback_event_q;
  logic          [       7:0] clean_d;
  logic          [       7:0] clean_q;
  logic          [       7:0] exit_sweeps;
  logic                       fallback_restart;
  logic                       fallback_sweep_end;
  logic                       rate_boost_q;

  // causes and log
  logic                       in_msg;
  logic          [NUM_PC-1:0] crc_event;
  logic          [NUM_PC-1:0] seq_event;
  logic          [NUM_PC-1:0] busy_event;
  logic          [NUM_PC-1:0] bad_frame_stray;
  logic          [  NUM_PC:0] overflow_event;
  logic                       any_cause;
  ret_cause_e                 lowest_cause;
  ret_cause_e                 first_d;
  ret_cause_e                 first_q;
  count_t                     crc_count_q;
  count_t                     seq_gap_count_q;
  count_t                     overflow_count_q;
  count_t                     missed_count_q;
  count_t                     busy_count_q;
  count_t                     stray_count_q;

  // outside message mode every frame is stray, good or bad
  assign in_msg = (mode_q == RET_MSG);
  assign crc_event = in_msg ? crc_err_i : '0;
  assign seq_event = in_msg ? seq_gap_i : '0;
  assign bad_frame_stray = in_msg ? '0 : crc_err_i;
  assign overflow_event = {wheel_overflow_i, overflow_i};

  // a busy timeout loses appended weak-row refreshes only while the busy method is in effect
  assign busy_event = (mode_q == RET_BUSY) ? busy_timeout_i : '0;

  assign any_cause = (crc_event != '0) || (seq_event != '0) || (overflow_event != '0) ||
      (missed_i != '0) || (busy_event != '0);

  always_comb begin
    lowest_cause = CAUSE_NONE;
    if (busy_event != '0) lowest_cause = CAUSE_BUSY;
    if (missed_i != '0) lowest_cause = CAUSE_MISSED;
    if (overflow_event != '0) lowest_cause = CAUSE_OVERFLOW;
    if (seq_event != '0) lowest_cause = CAUSE_SEQ_GAP;
    if (crc_event != '0) lowest_cause = CAUSE_CRC;
  end

  // an event in the cycle of a clear is kept
  always_comb begin
    first_d = clear_i ? CAUSE_NONE : first_q;
    if (first_d == CAUSE_NONE) first_d = lowest_cause;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q          <= CAUSE_NONE;
      crc_count_q      <= '0;
      seq_gap_count_q  <= '0;
      overflow_count_q <= '0;
      missed_count_q   <= '0;
      busy_count_q     <= '0;
      stray_count_q    <= '0;
    end else begin
      first_q <= first_d;
      crc_count_q <= count_add(crc_count_q, ones(crc_event), clear_i);
      seq_gap_count_q <= count_add(seq_gap_count_q, ones(seq_event), clear_i);
      overflow_count_q <= count_add(
          overflow_count_q, ones(overflow_i) + inc_t'(wheel_overflow_i), clear_i
      );
      missed_count_q <= count_add(missed_count_q, ones(missed_i), clear_i);
      busy_count_q <= count_add(busy_count_q, ones(busy_event), clear_i);
      stray_count_q <= count_add(
          stray_count_q, ones(stray_frame_i) + ones(bad_frame_stray), clear_i
      );
    end
  end

  // fallback: any cause restarts the run of clean sweeps
  assign exit_sweeps = (cfg_i.exit_sweeps == '0) ? 8'd1 : cfg_i.exit_sweeps;
  assign fallback_restart = any_cause;

  always_comb begin
    fallback_d = fallback_q;
    clean_d    = clean_q;
    if (any_cause) begin
      fallback_d = 1'b1;
      clean_d    = '0;
    end else if (fallback_q && fallback_sweep_end) begin
      if (clean_q + 1'b1 >= exit_sweeps) begin
        fallback_d = 1'b0;
        clean_d    = '0;
      end else begin
        clean_d = clean_q + 1'b1;
      end
    end
  end

  bhm_sweep_timer u_fallback_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_i),
      .restart_i   (fallback_restart),
      .trefi_i     (trefi_i),
      .temp_shift_i(temp_shift_i),
      .intervals_i (cfg_i.sweep_intervals),
      .sweep_end_o (fallback_sweep_end)
  );

  // mode change: old method at 4X for a sweep, MR15 write, new method at 4X for its period
  assign settle_end = (mode_q == RET_TABLE) ? wheel_revolution_i : change_sweep_end;

  always_comb begin
    state_d        = state_q;
    mode_d         = mode_q;
    target_d       = target_q;
    change_restart = 1'b0;
    unique case (state_q)
      CHANGE_IDLE: begin
        if (cfg_i.mode != mode_q) begin
          state_d        = CHANGE_DRAIN;
          target_d       = cfg_i.mode;
          change_restart = 1'b1;
        end
      end
      CHANGE_DRAIN: begin
        if (change_sweep_end) state_d = CHANGE_MRS;
      end
      CHANGE_MRS: begin
        if (mrs_done_i) begin
          state_d        = CHANGE_SETTLE;
          mode_d         = target_q;
          change_restart = 1'b1;
        end
      end
      CHANGE_SETTLE: begin
        if (settle_end) state_d = CHANGE_IDLE;
      end
      default: state_d = CHANGE_IDLE;
    endcase
  end

  bhm_sweep_timer u_change_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_i),
      .restart_i   (change_restart),
      .trefi_i     (trefi_i),
      .temp_shift_i(temp_shift_i),
      .intervals_i (cfg_i.sweep_intervals),
      .sweep_end_o (change_sweep_end)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= CHANGE_IDLE;
      mode_q           <= RET_NONE;
      target_q         <= RET_NONE;
      fallback_q       <= 1'b0;
      fallback_event_q <= 1'b0;
      clean_q          <= '0;
      rate_boost_q     <= 1'b0;
    end else begin
      state_q          <= state_d;
      mode_q           <= mode_d;
      target_q         <= target_d;
      fallback_q       <= fallback_d;
      fallback_event_q <= any_cause && !fallback_q;
      clean_q          <= clean_d;
      rate_boost_q     <= fallback_d || (state_d != CHANGE_IDLE);
    end
  end

  // settings of the deadline queues and the wheel
  logic unused_cfg;
  assign unused_cfg       = ^{cfg_i.window, cfg_i.urgent, cfg_i.slot_period, cfg_i.table_len};

  assign mode_o           = mode_q;
  assign rate_boost_o     = rate_boost_q;
  assign mrs_valid_o      = (state_q == CHANGE_MRS);
  assign mrs_value_o      = 8'(target_q);
  assign fallback_event_o = fallback_event_q;

  always_comb begin
    status_o                    = '0;
    status_o.fallback           = fallback_q;
    status_o.mode               = mode_q;
    status_o.changing           = (state_q != CHANGE_IDLE) || (cfg_i.mode != mode_q);
    status_o.first_cause        = first_q;
    status_o.crc_count          = crc_count_q;
    status_o.seq_gap_count      = seq_gap_count_q;
    status_o.overflow_count     = overflow_count_q;
    status_o.missed_count       = missed_count_q;
    status_o.busy_timeout_count = busy_count_q;
    status_o.stray_frame_count  = stray_count_q;
  end

  `BHM_ASSERT(MrsDoneOnlyWhenAsked, mrs_done_i |-> mrs_valid_o)
  `BHM_ASSERT(ModeChangesOnlyAtMrsDone, mode_q != $past(mode_q) |-> $past(mrs_done_i))
  `BHM_ASSERT(FallbackBoosts, fallback_q |-> rate_boost_o)
  `BHM_ASSERT(ChangeBoosts, (state_q != CHANGE_IDLE) |-> rate_boost_o)
  `BHM_ASSERT(EventEntersFallback, fallback_event_o |-> fallback_q)
  `BHM_ASSERT(CleanBelowExit, clean_q < exit_sweeps || !fallback_q)
  `BHM_ASSERT(TargetDiffersWhileChanging,
              (state_q inside {CHANGE_DRAIN, CHANGE_MRS}) |-> target_q != mode_q)

  `BHM_COVER(FallbackEntered, fallback_event_o)
  `BHM_COVER(FallbackLeft, !fallback_q && $past(fallback_q))
  `BHM_COVER(WriteDuringChange, (state_q != CHANGE_IDLE) && cfg_i.mode != target_q)

endmodule
