`include "bhm_assert.svh"

module bhm_timing_timer #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned SOURCES = 1,
    parameter int unsigned LAG     = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [SOURCES-1:0]            load_i,
    input  logic [SOURCES-1:0][WIDTH-1:0] cycles_i,
    output logic                          done_o,
    output logic                          done_next_o
);

  `BHM_ASSERT_INIT(TimerWidthLegal, WIDTH >= 2)
  `BHM_ASSERT_INIT(TimerSourcesLegal, SOURCES >= 1)

  logic [WIDTH-1:0] count_q, count_d;
  logic done_q, done_d;
  logic [WIDTH-1:0] remain;
  logic [SOURCES-1:0][WIDTH-1:0] reload;
  logic [SOURCES-1:0] above_remain;
  logic [SOURCES-1:0] pick;

  // A command chosen at t allows the next one at t + cycles. It reaches the timer LAG cycles
  // after its choice, so the count holds cycles - 1 - LAG.
  always_comb begin
    remain = (count_q == '0) ? '0 : count_q - 1'b1;
    for (int k = 0; k < SOURCES; k++) begin
      reload[k] = (cycles_i[k] <= WIDTH'(LAG)) ? '0 : cycles_i[k] - WIDTH'(LAG + 1);
      above_remain[k] = reload[k] > remain;
    end
  end

  // largest loaded value wins; compares depend on state and settings only
  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      pick[k] = load_i[k] && above_remain[k];
      for (int j = 0; j < SOURCES; j++) begin
        if (j < k && load_i[j] && reload[j] >= reload[k]) pick[k] = 1'b0;
        if (j > k && load_i[j] && reload[j] > reload[k]) pick[k] = 1'b0;
      end
    end
  end

  always_comb begin
    count_d = remain;
    done_d  = (count_q <= WIDTH'(1));
    for (int k = 0; k < SOURCES; k++) begin
      if (pick[k]) count_d = reload[k];
      if (load_i[k] && reload[k] != '0) done_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_q  <= 1'b1;
    end else begin
      count_q <= count_d;
      done_q  <= done_d;
    end
  end

  assign done_o      = done_q;
  assign done_next_o = done_d;

  `BHM_ASSERT(DoneMatchesCount, done_q == (count_q == '0))
  `BHM_ASSERT(PickOneHot, $onehot0(pick))

endmodule
