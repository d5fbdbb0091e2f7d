`include "bhm_assert.svh"

module bhm_rr_arb #(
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

  // mask of requesters at or above the one after the last grant
  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked, pick_all;

  // Bits above the lowest set one, by an OR in log steps. The borrow chain of x - 1 is
  // built as a ripple, which is too slow across the 128 entries of the reorder buffer.
  function automatic logic [N-1:0] above_lowest(input logic [N-1:0] bits);
    logic [N-1:0] above;
    above = bits << 1;
    for (int unsigned step = 1; step < N; step *= 2) begin
      above = above | (above << step);
    end
    return above;
  endfunction

  assign masked_req = req_i & mask_q;

  always_comb begin
    pick_masked = masked_req & ~above_lowest(masked_req);
    pick_all    = req_i & ~above_lowest(req_i);
    gnt_o       = (masked_req != '0) ? pick_masked : pick_all;
    valid_o     = (req_i != '0);
  end

  // the grant is one-hot, so an OR of the granted indices encodes it
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o = gnt_idx_o | (gnt_o[i] ? IDX_W'(i) : '0);
    end
  end

  // next mask keeps only requesters above the granted one
  always_comb begin
    mask_d = mask_q;
    if (advance_i && valid_o) begin
      mask_d = above_lowest(gnt_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '1;
    else mask_q <= mask_d;
  end

  `BHM_ASSERT(GrantOneHot, $onehot0(gnt_o))
  `BHM_ASSERT(GrantOnlyRequested, (gnt_o & ~req_i) == '0)
  `BHM_ASSERT(GrantWhenRequested, (req_i != '0) == (gnt_o != '0))

endmodule
