bind bhm_replay bhm_replay_check #(
    .NUM_BANKS(NUM_BANKS),
    .ROW_BITS (ROW_BITS)
) u_replay_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pin_row_i     (pin_row_i),
    .pin_col_i     (pin_col_i),
    .pin_entry_i   (pin_entry_i),
    .active_o      (active_o),
    .issue_o       (issue_o),
    .issue_replay_o(issue_replay_o),
    .row_cmd_o     (row_cmd_o),
    .col_issue_o   (col_issue_o),
    .ack_valid_o   (ack_valid_o),
    .ack_row_o     (ack_row_o),
    .ack_col_o     (ack_col_o),
    .replay_count_o(replay_count_o),
    .track_i       (1'b1)
);
