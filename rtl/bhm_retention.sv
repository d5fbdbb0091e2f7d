`include "bhm_assert.svh"

module bhm_retention
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_ret_t        cfg_i,
    input logic            clear_i,
    input logic     [15:0] trefi_i,
    input logic     [ 1:0] temp_shift_i,
    input logic            init_done_i,

    // base die sideband
    input logic [NUM_PC-1:0][3:0] sb_data_i,
    input logic [NUM_PC-1:0]      sb_strobe_i,
    input logic                   sb_resync_i,

    // weak-row table window
    input  logic                       win_en_i,
    input  logic                       win_we_i,
    input  logic       [WRT_IDX_W-1:0] win_idx_i,
    input  wrt_entry_t                 win_wdata_i,
    output wrt_entry_t                 win_rdata_o,

    // deadline queues of the pseudo channels
    output logic      [NUM_PC-1:0] dlq_push_valid_o,
    output weak_row_t [NUM_PC-1:0] dlq_push_row_o,
    input  logic      [NUM_PC-1:0] dlq_push_ready_i,
    input  logic      [NUM_PC-1:0] dlq_missed_i,
    input  logic      [NUM_PC-1:0] busy_timeout_i,

    // refresh rate and the base die's mode register
    output logic       rate_boost_o,
    output logic       mrs_valid_o,
    output logic [7:0] mrs_value_o,
    input  logic       mrs_done_i,

    output logic        [NUM_PC-1:0] sb_idle_o,
    output logic                     wheel_wake_o,
    output ret_status_t              status_o,
    output logic                     fallback_event_o
);

  ret_mode_e              mode;
  logic      [NUM_PC-1:0] frame_valid;
  weak_row_t [NUM_PC-1:0] frame;
  logic      [NUM_PC-1:0] crc_err;
  logic      [NUM_PC-1:0] seq_gap;
  logic      [NUM_PC-1:0] frame_push;
  logic      [NUM_PC-1:0] overflow;
  logic      [NUM_PC-1:0] stray_frame;
  logic      [NUM_PC-1:0] wheel_push;
  weak_row_t              wheel_row;
  logic                   wheel_overflow;
  logic                   wheel_revolution;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_rx
    bhm_sb_rx u_sb_rx (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sb_data_i    (sb_data_i[pc]),
        .sb_strobe_i  (sb_strobe_i[pc]),
        .resync_i     (sb_resync_i),
        .frame_valid_o(frame_valid[pc]),
        .frame_o      (frame[pc]),
        .crc_err_o    (crc_err[pc]),
        .seq_gap_o    (seq_gap[pc]),
        .idle_o       (sb_idle_o[pc])
    );
  end

  bhm_wrt u_wrt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (mode == RET_TABLE),
      .slot_period_i(cfg_i.slot_period),
      .table_len_i  (cfg_i.table_len),
      .temp_shift_i (temp_shift_i),
      .win_en_i     (win_en_i),
      .win_we_i     (win_we_i),
      .win_idx_i    (win_idx_i),
      .win_wdata_i  (win_wdata_i),
      .win_rdata_o  (win_rdata_o),
      .push_valid_o (wheel_push),
      .push_row_o   (wheel_row),
      .push_ready_i (dlq_push_ready_i),
      .overflow_o   (wheel_overflow),
      .revolution_o (wheel_revolution),
      .wake_o       (wheel_wake_o)
  );

  // frames feed the deadline queues only while address messages are the method in
  // effect; a full queue drops the frame and counts as an overflow
  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      frame_push[pc]  = frame_valid[pc] && (mode == RET_MSG);
      overflow[pc]    = frame_push[pc] && !dlq_push_ready_i[pc];
      stray_frame[pc] = frame_valid[pc] && (mode != RET_MSG);
      dlq_push_valid_o[pc] = (frame_push[pc] && dlq_push_ready_i[pc]) || wheel_push[pc];
      dlq_push_row_o[pc] = frame_push[pc] ? frame[pc] : wheel_row;
    end
  end

  bhm_ret_ctrl u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .clear_i           (clear_i),
      .trefi_i           (trefi_i),
      .temp_shift_i      (temp_shift_i),
      .init_done_i       (init_done_i),
      .crc_err_i         (crc_err),
      .seq_gap_i         (seq_gap),
      .overflow_i        (overflow),
      .missed_i          (dlq_missed_i),
      .busy_timeout_i    (busy_timeout_i),
      .stray_frame_i     (stray_frame),
      .wheel_overflow_i  (wheel_overflow),
      .wheel_revolution_i(wheel_revolution),
      .mode_o            (mode),
      .rate_boost_o      (rate_boost_o),
      .mrs_valid_o       (mrs_valid_o),
      .mrs_value_o       (mrs_value_o),
      .mrs_done_i        (mrs_done_i),
      .status_o          (status_o),
      .fallback_event_o  (fallback_event_o)
  );

  `BHM_ASSERT(OnePushSource, (frame_push & wheel_push) == '0)

endmodule
