bind bhm_txq bhm_txq_check #(
    .NUM_BANKS  (NUM_BANKS),
    .ROW_BITS   (ROW_BITS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_txq_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_sched_i     (cfg_sched_i),
    .ins_req_i       (ins_req_i),
    .int_req_i       (int_req_i),
    .col_issue_i     (col_issue_i),
    .issue_entry_i   (issue_entry_i),
    .rd_done_valid_i (rd_done_valid_i),
    .rd_done_qidx_i  (rd_done_qidx_i),
    .rd_done_result_i(rd_done_result_i),
    .valid_o         (valid_o),
    .entries_o       (entries_o),
    .older_o         (older_o),
    .ins_fire_o      (ins_fire_o),
    .ins_slot_o      (ins_slot_o),
    .int_fire_o      (int_fire_o),
    .int_slot_o      (int_slot_o),
    .track_i         (1'b1)
);
