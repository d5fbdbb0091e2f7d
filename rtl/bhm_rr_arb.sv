`include "bhm_assert.svh"

module bhm_rr_arb
  import bhm_pkg::*;
#(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             valid_o
);

  // mask of requesters above the last grant
  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] above_masked;
  logic [N-1:0] above_all;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;
  logic         masked_any;

  // both picks are formed side by side so that the select comes last
  assign masked_req   = req_i & mask_q;
  assign masked_any   = masked_req != '0;
  assign above_masked = N'(above_lowest(LOWEST_W'(masked_req)));
  assign above_all    = N'(above_lowest(LOWEST_W'(req_i)));
  assign pick_masked  = masked_req & ~above_masked;
  assign pick_all     = req_i & ~above_all;
  assign gnt_o        = masked_any ? pick_masked : pick_all;
  assign valid_o      = req_i != '0;

  // the grant is one-hot, so an OR of the granted indices encodes it
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o = gnt_idx_o | (gnt_o[i] ? IDX_W'(i) : '0);
    end
  end

  // the requesters above a grant are those above the lowest request it was taken from,
  // so the new mask comes from the same prefix as the pick and not from the grant
  always_comb begin
    mask_d = mask_q;
    if (advance_i && valid_o) begin
      mask_d = masked_any ? above_masked : above_all;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '1;
    else mask_q <= mask_d;
  end

  `BHM_ASSERT_INIT(WidthFits, N <= LOWEST_W)
  `BHM_ASSERT(GrantOneHot, $onehot0(gnt_o))
  `BHM_ASSERT(GrantOnlyRequested, (gnt_o & ~req_i) == '0)
  `BHM_ASSERT(GrantWhenRequested, (req_i != '0) == (gnt_o != '0))
  `BHM_ASSERT(MaskAboveGrant, advance_i && valid_o |-> mask_d == N'(above_lowest(LOWEST_W'(gnt_o))))

endmodule
