bind bhm_fifo bhm_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .push_i (push_i),
    .data_i (data_i),
    .pop_i  (pop_i),
    .data_o (data_o),
    .full_o (full_o),
    .empty_o(empty_o),
    .count_o(count_o),
    .track_i(1'b1)
);
