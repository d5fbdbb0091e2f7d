`include "bhm_assert.svh"

module bhm_dlq
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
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

  assign push_ready_o = 1'b1;
  assign req_valid_o  = 1'b0;
  assign req_cmd_o    = '0;
  assign req_urgent_o = 1'b0;
  assign req_high_o   = 1'b0;
  assign empty_o      = 1'b1;
  assign soon_o       = 1'b0;
  assign missed_o     = 1'b0;
  assign status_o     = '0;

endmodule
