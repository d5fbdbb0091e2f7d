bind bhm_dlq bhm_dlq_check #(
    .NUM_BANKS(NUM_BANKS),
    .ROW_BITS (ROW_BITS),
    .DEPTH    (DEPTH)
) u_dlq_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (push_valid_i),
    .push_row_i   (push_row_i),
    .push_ready_o (push_ready_o),
    .bank_open_i  (bank_open_i),
    .open_row_i   (open_row_i),
    .ack_row_cmd_i(ack_row_cmd_i),
    .req_valid_o  (req_valid_o),
    .req_cmd_o    (req_cmd_o),
    .req_gnt_i    (req_gnt_i),
    .empty_o      (empty_o),
    .status_o     (status_o),
    .key_bank_i   ('0),
    .key_row_i    ('0)
);
