`include "bhm_assert.svh"

module bhm_temp_filter (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [ 1:0] temp_rate_i,
    input  logic [15:0] stable_i,
    output logic [ 1:0] temp_shift_o
);

  localparam int unsigned RATE_W = 2;
  localparam int unsigned STABLE_W = 16;

  logic [  RATE_W-1:0] rate_sync;
  logic [  RATE_W-1:0] candidate_q;
  logic [STABLE_W-1:0] run_q;
  logic [  RATE_W-1:0] rate_q;
  logic [  RATE_W-1:0] shift_q;

  bhm_sync #(
      .WIDTH (RATE_W),
      .STAGES(2)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (temp_rate_i),
      .q_o   (rate_sync)
  );

  // run counts the cycles the candidate has been seen after its first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      run_q       <= '0;
    end else if (rate_sync != candidate_q) begin
      candidate_q <= rate_sync;
      run_q       <= '0;
    end else if (run_q != '1) begin
      run_q <= run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= '0;
    end else if (rate_sync == candidate_q && {1'b0, run_q} + 1'b1 >= {1'b0, stable_i}) begin
      rate_q <= candidate_q;
    end
  end

  // codes 2 and 3 both mean 4X
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else begin
      shift_q <= rate_q[1] ? 2'd2 : {1'b0, rate_q[0]};
    end
  end

  assign temp_shift_o = shift_q;

  `BHM_ASSERT(ShiftLegal, temp_shift_o != 2'd3)
  `BHM_ASSERT(RateFollowsCandidate, rate_q != $past(rate_q) |-> rate_q == $past(candidate_q))

endmodule
