bind bhm_wdb bhm_wdb_check #(
    .DEPTH(DEPTH)
) u_wdb_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .line_drop_i      (line_drop_i),
    .w_valid_i        (w_valid_i),
    .w_ready_o        (w_ready_o),
    .done_valid_o     (done_valid_o),
    .done_req_o       (done_req_o),
    .done_drop_o      (done_drop_o),
    .done_empty_o     (done_empty_o),
    .scrub_alloc_gnt_o(scrub_alloc_gnt_o),
    .scrub_alloc_idx_o(scrub_alloc_idx_o),
    .free_valid_i     (free_valid_i),
    .free_idx_i       (free_idx_i),
    .free_q           (free_q),
    .key_i            ('0)
);
