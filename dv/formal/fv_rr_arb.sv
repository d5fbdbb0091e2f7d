`include "bhm_assert.svh"

module fv_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic [N-1:0] gnt_o;
  logic [IDX_W-1:0] gnt_idx_o;
  logic valid_o;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  bhm_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt_o),
      .gnt_idx_o(gnt_idx_o),
      .valid_o  (valid_o)
  );

  bhm_rr_arb_check #(
      .N(N)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt_o),
      .gnt_idx_o(gnt_idx_o),
      .valid_o  (valid_o)
  );

endmodule
