`include "bhm_assert.svh"

module bhm_rr_arb_check #(
    parameter  int unsigned N      = 4,
    localparam int unsigned IDX_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [    N-1:0] req_i,
    input logic             advance_i,
    input logic [    N-1:0] gnt_o,
    input logic [IDX_W-1:0] gnt_idx_o,
    input logic             valid_o
);

  // advances that went to others while a request was held
  logic [N-1:0][WAIT_W-1:0] wait_q;
  logic [N-1:0] served;

  for (genvar i = 0; i < N; i++) begin : g_wait
    assign served[i] = (wait_q[i] < WAIT_W'(N));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (advance_i && gnt_o[i])) begin
        wait_q[i] <= '0;
      end else if (advance_i && valid_o && served[i]) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
  end

  // grant
  `BHM_ASSERT(ArbGrantOneHot, (gnt_o & (gnt_o - 1'b1)) == '0)
  `BHM_ASSERT(ArbGrantRequested, (gnt_o & ~req_i) == '0)
  `BHM_ASSERT(ArbValid, valid_o == (req_i != '0))
  `BHM_ASSERT(ArbGrantWhenValid, (gnt_o != '0) == valid_o)
  `BHM_ASSERT(ArbIndex, !valid_o || gnt_o == (N'(1) << gnt_idx_o))

  // a held request is granted before N - 1 other grants have been taken
  `BHM_ASSERT(ArbFair, served == '1)

endmodule
