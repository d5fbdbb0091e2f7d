`include "bhm_assert.svh"

module bhm_power
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_power_t cfg_i,
    input logic       init_done_i,

    // pseudo channel state
    input logic [NUM_PC-1:0] queue_empty_i,
    input logic [NUM_PC-1:0] ref_due_i,
    input logic [NUM_PC-1:0] banks_closed_i,
    input logic [NUM_PC-1:0] port_idle_i,
    input logic [NUM_PC-1:0] recovering_i,
    input logic [NUM_PC-1:0] dlq_empty_i,
    input logic [NUM_PC-1:0] dlq_soon_i,
    input logic [NUM_PC-1:0] sb_idle_i,
    input logic              wheel_wake_i,

    // mode-register write for the retention unit
    input  logic       ret_mrs_valid_i,
    input  logic [7:0] ret_mrs_value_i,
    output logic       ret_mrs_done_o,

    // control of the pseudo channels
    output logic     [NUM_PC-1:0] sched_enable_o,
    output logic     [NUM_PC-1:0] host_block_o,
    output logic     [NUM_PC-1:0] self_refresh_o,
    output logic     [NUM_PC-1:0] cmd_valid_o,
    output row_cmd_t [NUM_PC-1:0] cmd_o,
    input  logic     [NUM_PC-1:0] cmd_ready_i,
    output logic                  sb_resync_o,

    // PHY and controller updates
    input  logic phy_upd_req_i,
    output logic phy_upd_ack_o,
    output logic ctl_upd_req_o,
    input  logic ctl_upd_ack_i,

    output pwr_state_e state_o,
    output logic       upd_overrun_o
);

  assign ret_mrs_done_o = 1'b0;
  assign sched_enable_o = {NUM_PC{init_done_i}};
  assign host_block_o   = '0;
  assign self_refresh_o = '0;
  assign cmd_valid_o    = '0;
  assign cmd_o          = '0;
  assign sb_resync_o    = 1'b0;
  assign phy_upd_ack_o  = 1'b0;
  assign ctl_upd_req_o  = 1'b0;
  assign state_o        = PWR_ACTIVE;
  assign upd_overrun_o  = 1'b0;

endmodule
