bind bhm_rr_arb bhm_rr_arb_check #(
    .N(N)
) u_rr_arb_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .gnt_o    (gnt_o),
    .gnt_idx_o(gnt_idx_o),
    .valid_o  (valid_o)
);
