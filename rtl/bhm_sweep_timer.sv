`include "bhm_assert.svh"

module bhm_sweep_timer (
    input logic clk_i,
    input logic rst_ni,

    input logic        enable_i,
    input logic        restart_i,
    input logic [15:0] trefi_i,
    input logic [ 1:0] temp_shift_i,
    input logic [15:0] intervals_i,

    output logic sweep_end_o
);

  // one sweep at 4X: intervals of tREFI >> (temperature shift + 2)
  localparam logic [2:0] BoostShift = 3'd2;

  logic [15:0] interval_len;
  logic [15:0] interval_load;
  logic [15:0] count_load;
  logic [15:0] interval_d;
  logic [15:0] interval_q;
  logic [15:0] count_d;
  logic [15:0] count_q;
  logic        interval_end;

  assign interval_len = trefi_i >> (3'(temp_shift_i) + BoostShift);
  assign interval_load = (interval_len == '0) ? '0 : interval_len - 1'b1;
  assign count_load = (intervals_i == '0) ? '0 : intervals_i - 1'b1;
  assign interval_end = (interval_q == '0);
  assign sweep_end_o = enable_i && !restart_i && interval_end && (count_q == '0);

  always_comb begin
    interval_d = interval_q;
    count_d    = count_q;
    if (restart_i) begin
      interval_d = interval_load;
      count_d    = count_load;
    end else if (enable_i) begin
      if (interval_end) begin
        interval_d = interval_load;
        count_d    = (count_q == '0) ? count_load : count_q - 1'b1;
      end else begin
        interval_d = interval_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
      count_q    <= '0;
    end else begin
      interval_q <= interval_d;
      count_q    <= count_d;
    end
  end

  `BHM_ASSERT_KNOWN(SweepEndKnown, sweep_end_o)

endmodule
