bind bhm_age_matrix bhm_age_matrix_check #(
    .N(N)
) u_age_matrix_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (alloc_i),
    .req_i   (req_i),
    .oldest_o(oldest_o),
    .older_o (older_o)
);
