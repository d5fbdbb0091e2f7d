`include "bhm_assert.svh"

module bhm_sb_rx
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [3:0] sb_data_i,
    input logic       sb_strobe_i,

    // the next good frame sets the expected sequence number
    input logic resync_i,

    output logic      frame_valid_o,
    output weak_row_t frame_o,
    output logic      crc_err_o,
    output logic      seq_gap_o,
    output logic      idle_o
);

  assign frame_valid_o = 1'b0;
  assign frame_o       = '0;
  assign crc_err_o     = 1'b0;
  assign seq_gap_o     = 1'b0;
  assign idle_o        = 1'b1;

endmodule
