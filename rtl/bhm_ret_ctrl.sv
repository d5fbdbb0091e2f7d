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

  assign mode_o           = RET_NONE;
  assign rate_boost_o     = 1'b0;
  assign mrs_valid_o      = 1'b0;
  assign mrs_value_o      = '0;
  assign status_o         = '0;
  assign fallback_event_o = 1'b0;

endmodule
