bind bhm_sched bhm_sched_check #(
    .NUM_ENTRIES(NUM_ENTRIES)
) u_sched_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_i             (run),
    .dir_write_i       (dir_write_q),
    .dir_write_next_i  (dir_write_d),
    .rd_head_starving_i(rd_head_starving_q),
    .wr_head_starving_i(wr_head_starving_q),
    .cont_valid_next_i (cont_valid_d),
    .col_enable_i      (col_enable),
    .col_req_i         (col_req),
    .col_issue_i       (col_choice.op != bhm_pkg::COL_NOP)
);
