`include "bhm_assert.svh"

module fv_sched
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS   = 2,
    parameter  int unsigned ROW_BITS    = 1,
    parameter  int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        enable_i,
    input logic                                        hold_i,
    input logic                                        host_block_i,
    input cfg_sched_t                                  cfg_sched_i,
    input logic       [NUM_ENTRIES-1:0]                valid_i,
    input txq_entry_t [NUM_ENTRIES-1:0]                entries_i,
    input logic       [NUM_ENTRIES-1:0]                alloc_i,
    input logic       [     QIDX_W-1:0]                wr_pending_i,
    input logic                                        ins_event_valid_i,
    input logic       [ MAX_BANK_W-1:0]                ins_event_bank_i,
    input logic       [  MAX_ROW_W-1:0]                ins_event_row_i,
    input logic                                        ins_event_conflict_i,
    input logic       [NUM_ENTRIES-1:0]                chk_hit_i,
    input logic       [NUM_ENTRIES-1:0]                chk_fill_i,
    input logic       [NUM_ENTRIES-1:0]                chk_block_i,
    input logic       [NUM_ENTRIES-1:0][CBC_IDX_W-1:0] chk_idx_i,
    input logic                                        cbc_stall_i,
    input logic       [  NUM_BANKS-1:0]                bank_open_i,
    input logic       [  NUM_BANKS-1:0][ ROW_BITS-1:0] open_row_i,
    input logic       [  NUM_BANKS-1:0]                act_ok_i,
    input logic       [  NUM_BANKS-1:0]                pre_ok_i,
    input logic       [  NUM_BANKS-1:0]                rd_ok_i,
    input logic       [  NUM_BANKS-1:0]                wr_ok_i,
    input logic                                        prea_ok_i,
    input logic                                        ref_ok_i,
    input logic                                        mrs_ok_i,
    input logic       [  NUM_BANKS-1:0]                refpb_ok_i,
    input logic                                        pde_ok_i,
    input logic                                        pdx_ok_i,
    input logic                                        sre_ok_i,
    input logic                                        srx_ok_i,
    input logic                                        init_cmd_valid_i,
    input row_cmd_t                                    init_cmd_i,
    input logic                                        ref_req_valid_i,
    input row_cmd_t                                    ref_req_cmd_i,
    input logic                                        ref_req_urgent_i,
    input logic       [  NUM_BANKS-1:0]                ref_hold_i,
    input logic                                        wk_req_valid_i,
    input row_cmd_t                                    wk_req_cmd_i,
    input logic                                        wk_req_urgent_i,
    input logic                                        wk_req_high_i,
    input logic                                        rd_credit_ok_i,
    input logic                                        fwd_credit_ok_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // the age order comes from the queue's own matrix, one new entry at a time
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older;
  logic [NUM_ENTRIES-1:0] head;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume ((alloc_i & (alloc_i - 1'b1)) == '0);
    assume ((alloc_i & valid_i) == '0);
    assume (!fwd_credit_ok_i || rd_credit_ok_i);
  end

  bhm_age_matrix #(
      .N(NUM_ENTRIES)
  ) u_age (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .alloc_i (alloc_i),
      .req_i   (valid_i),
      .oldest_o(head),
      .older_o (older)
  );

  logic init_cmd_ready;
  logic ref_req_gnt;
  logic wk_req_gnt;
  row_cmd_t row_cmd;
  col_issue_t col_issue;
  logic [NUM_ENTRIES-1:0] issue_entry;
  logic cont_pending;

  bhm_sched #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .hold_i              (hold_i),
      .host_block_i        (host_block_i),
      .cfg_sched_i         (cfg_sched_i),
      .valid_i             (valid_i),
      .entries_i           (entries_i),
      .older_i             (older),
      .head_i              (head),
      .wr_pending_i        (wr_pending_i),
      .ins_event_valid_i   (ins_event_valid_i),
      .ins_event_bank_i    (ins_event_bank_i),
      .ins_event_row_i     (ins_event_row_i),
      .ins_event_conflict_i(ins_event_conflict_i),
      .chk_hit_i           (chk_hit_i),
      .chk_fill_i          (chk_fill_i),
      .chk_block_i         (chk_block_i),
      .chk_idx_i           (chk_idx_i),
      .cbc_stall_i         (cbc_stall_i),
      .bank_open_i         (bank_open_i),
      .open_row_i          (open_row_i),
      .act_ok_i            (act_ok_i),
      .pre_ok_i            (pre_ok_i),
      .rd_ok_i             (rd_ok_i),
      .wr_ok_i             (wr_ok_i),
      .prea_ok_i           (prea_ok_i),
      .ref_ok_i            (ref_ok_i),
      .mrs_ok_i            (mrs_ok_i),
      .refpb_ok_i          (refpb_ok_i),
      .pde_ok_i            (pde_ok_i),
      .pdx_ok_i            (pdx_ok_i),
      .sre_ok_i            (sre_ok_i),
      .srx_ok_i            (srx_ok_i),
      .init_cmd_valid_i    (init_cmd_valid_i),
      .init_cmd_i          (init_cmd_i),
      .init_cmd_ready_o    (init_cmd_ready),
      .replay_active_i     (1'b0),
      .replay_row_cmd_i    ('0),
      .replay_col_issue_i  ('0),
      .ref_req_valid_i     (ref_req_valid_i),
      .ref_req_cmd_i       (ref_req_cmd_i),
      .ref_req_urgent_i    (ref_req_urgent_i),
      .ref_req_gnt_o       (ref_req_gnt),
      .ref_hold_i          (ref_hold_i),
      .wk_req_valid_i      (wk_req_valid_i),
      .wk_req_cmd_i        (wk_req_cmd_i),
      .wk_req_urgent_i     (wk_req_urgent_i),
      .wk_req_high_i       (wk_req_high_i),
      .wk_req_gnt_o        (wk_req_gnt),
      .rd_credit_ok_i      (rd_credit_ok_i),
      .fwd_credit_ok_i     (fwd_credit_ok_i),
      .row_cmd_o           (row_cmd),
      .col_issue_o         (col_issue),
      .row_flight_bank_o   (),
      .row_flight_act_o    (),
      .row_flight_pc_o     (),
      .row_flight_prea_o   (),
      .col_flight_bank_o   (),
      .col_flight_rd_o     (),
      .col_flight_wr_o     (),
      .col_flight_auto_o   (),
      .own_row_cmd_o       (),
      .own_col_issue_o     (),
      .issue_entry_o       (issue_entry),
      .cont_pending_o      (cont_pending)
  );

endmodule
