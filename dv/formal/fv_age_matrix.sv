`include "bhm_assert.svh"

module fv_age_matrix #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] alloc_i,
    input logic [N-1:0] req_i
);

  logic [N-1:0] oldest_o;
  logic [N-1:0][N-1:0] older_o;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // an entry does not request in the cycle it is allocated
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((alloc_i & req_i) == '0);
  end

  bhm_age_matrix #(
      .N(N)
  ) u_age (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .alloc_i (alloc_i),
      .req_i   (req_i),
      .oldest_o(oldest_o),
      .older_o (older_o)
  );

  bhm_age_matrix_check #(
      .N(N)
  ) u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .alloc_i (alloc_i),
      .req_i   (req_i),
      .oldest_o(oldest_o),
      .older_o (older_o)
  );

endmodule
