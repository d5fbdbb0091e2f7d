`include "bhm_assert.svh"

module bhm_age_matrix_check #(
    parameter int unsigned N = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [N-1:0]        alloc_i,
    input logic [N-1:0]        req_i,
    input logic [N-1:0]        oldest_o,
    input logic [N-1:0][N-1:0] older_o
);

  // allocation order since reset, of every pair
  logic [N-1:0] seen_q;
  logic [N-1:0][N-1:0] before_q;
  logic [N-1:0][N-1:0] column;
  logic [N-1:0] transitive;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_q <= '0;
    else seen_q <= seen_q | alloc_i;
  end

  // of two allocated together the higher index is the older
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (alloc_i[i]) before_q[i] <= alloc_i & ((N'(1) << i) - 1'b1);
        else before_q[i] <= before_q[i] | alloc_i;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      transitive[i] = 1'b1;
      for (int unsigned j = 0; j < N; j++) begin
        column[i][j] = older_o[j][i];
        if (older_o[i][j] && (older_o[j] & ~older_o[i]) != '0) transitive[i] = 1'b0;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_check
    // a strict total order
    `BHM_ASSERT(AgeIrreflexive, !older_o[i][i])
    `BHM_ASSERT(AgeAntisymmetric, ((older_o[i] ^ column[i]) | (N'(1) << i)) == '1)
    `BHM_ASSERT(AgeTransitive, transitive[i])

    // it follows the allocations
    `BHM_ASSERT(AgeOrder, !seen_q[i] || ((older_o[i] ^ before_q[i]) & seen_q & ~(N'(1) << i)) == '0)

    // the oldest request has no older request
    `BHM_ASSERT(AgeOldestFirst, !oldest_o[i] || (req_i & column[i]) == '0)
  end

  `BHM_ASSERT(AgeOldestOneHot, (oldest_o & (oldest_o - 1'b1)) == '0)
  `BHM_ASSERT(AgeOldestRequested, (oldest_o & ~req_i) == '0)
  `BHM_ASSERT(AgeOldestWhenRequested, (oldest_o != '0) == (req_i != '0))

endmodule
