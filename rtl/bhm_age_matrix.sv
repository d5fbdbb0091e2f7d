`include "bhm_assert.svh"

module bhm_age_matrix #(
    parameter int unsigned N = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // entries allocated this cycle; of two allocated together the higher index counts as older
    input logic [N-1:0] alloc_i,

    input  logic [N-1:0] req_i,
    output logic [N-1:0] oldest_o,

    // older_o[i][j]: entry i was allocated before entry j
    output logic [N-1:0][N-1:0] older_o
);

  `BHM_ASSERT_INIT(AgeMatrixSize, N >= 2)

  // upper triangle only, the lower half is its complement
  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < N; j++) begin : g_col
      if (i < j) begin : g_upper
        logic older_q;
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) older_q <= 1'b0;
          else if (alloc_i[i]) older_q <= 1'b0;
          else if (alloc_i[j]) older_q <= 1'b1;
        end
        assign older_o[i][j] = older_q;
      end else if (i > j) begin : g_lower
        assign older_o[i][j] = !older_o[j][i];
      end else begin : g_diag
        assign older_o[i][j] = 1'b0;
      end
    end
  end

  // oldest of the requesting set
  for (genvar i = 0; i < N; i++) begin : g_oldest
    logic [N-1:0] older_req;
    for (genvar j = 0; j < N; j++) begin : g_term
      assign older_req[j] = req_i[j] && older_o[j][i];
    end
    assign oldest_o[i] = req_i[i] && (older_req == '0);
  end

  `BHM_ASSERT(OldestOneHot, $onehot0(oldest_o))
  `BHM_ASSERT(OldestWhenRequested, (req_i != '0) == (oldest_o != '0))
  `BHM_ASSERT(AllocNotRequesting, (alloc_i & req_i) == '0)

endmodule
