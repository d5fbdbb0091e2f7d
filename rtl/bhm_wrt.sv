`include "bhm_assert.svh"

module bhm_wrt
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the wheel runs while the table mode is in effect
    input logic                  run_i,
    input logic [RET_TIME_W-1:0] slot_period_i,
    input logic [   WRT_IDX_W:0] table_len_i,
    input logic [           1:0] temp_shift_i,

    // register window, only while the wheel is stopped
    input  logic                       win_en_i,
    input  logic                       win_we_i,
    input  logic       [WRT_IDX_W-1:0] win_idx_i,
    input  wrt_entry_t                 win_wdata_i,
    output wrt_entry_t                 win_rdata_o,

    // pushes into the deadline queues
    output logic      [NUM_PC-1:0] push_valid_o,
    output weak_row_t              push_row_o,
    input  logic      [NUM_PC-1:0] push_ready_i,

    output logic overflow_o,
    output logic revolution_o,
    output logic wake_o
);

  assign win_rdata_o  = '0;
  assign push_valid_o = '0;
  assign push_row_o   = '0;
  assign overflow_o   = 1'b0;
  assign revolution_o = 1'b0;
  assign wake_o       = 1'b0;

endmodule
