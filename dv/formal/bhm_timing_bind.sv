// The tracker takes each command a cycle after its choice, so the check follows its inputs
// and compares them with the readiness that was offered for their choice.
bind bhm_timing bhm_timing_check #(
    .NUM_BANKS(NUM_BANKS)
) u_timing_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cfg_i     (cfg_i),
    .row_cmd_i (row_cmd_i),
    .col_cmd_i (col_cmd_i),
    .act_ok_o  (act_ok_past_q),
    .pre_ok_o  (pre_ok_past_q),
    .rd_ok_o   (rd_ok_past_q),
    .wr_ok_o   (wr_ok_past_q),
    .refpb_ok_o(refpb_ok_past_q)
);
