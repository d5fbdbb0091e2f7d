bind bhm_bresp bhm_bresp_check #(
    .DEPTH    (DEPTH),
    .PORTS    (PORTS),
    .PENDING_W(PENDING_W)
) u_bresp_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i    (alloc_id_i),
    .alloc_room_o  (alloc_room_o),
    .split_valid_i (split_valid_i),
    .split_last_i  (split_last_i),
    .split_drop_i  (split_drop_i),
    .split_tag_o   (split_tag_o),
    .retire_valid_i(retire_valid_i),
    .retire_tag_i  (retire_tag_i),
    .b_id_o        (b_id_o),
    .b_resp_o      (b_resp_o),
    .b_valid_o     (b_valid_o),
    .b_ready_i     (b_ready_i)
);
