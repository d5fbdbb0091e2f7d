`include "bhm_assert.svh"

module fv_replay
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS = 2,
    parameter  int unsigned ROW_BITS  = 1,
    parameter  int unsigned SKIP_W    = 5,
    parameter  int unsigned PAR_LAT   = 1,

    // stages between the command mux and the pins, three in the PHY port
    parameter int unsigned PIPE = 3,

    // errors reported after this many recoveries are left out, zero for none
    parameter int unsigned MAX_ERRORS = 0,

    localparam int unsigned BANK_W = $clog2(NUM_BANKS)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    par_err_i,
    input row_op_e                 orig_row_op_i,
    input logic    [   BANK_W-1:0] orig_row_bank_i,
    input logic    [ ROW_BITS-1:0] orig_row_row_i,
    input col_op_e                 orig_col_op_i,
    input logic    [   BANK_W-1:0] orig_col_bank_i,
    input logic    [          1:0] orig_col_tag_i,
    input logic    [NUM_BANKS-1:0] act_ok_i,
    input logic    [NUM_BANKS-1:0] pre_ok_i,
    input logic    [NUM_BANKS-1:0] rd_ok_i,
    input logic    [NUM_BANKS-1:0] wr_ok_i,
    input logic    [NUM_BANKS-1:0] refpb_ok_i,
    input logic                    prea_ok_i,
    input logic                    ref_ok_i,
    input logic                    mrs_ok_i,
    input logic                    pde_ok_i,
    input logic                    pdx_ok_i,
    input logic                    sre_ok_i,
    input logic                    srx_ok_i,
    input logic                    rd_credit_ok_i,
    input logic                    fwd_credit_ok_i,
    input logic                    track_i
);

  logic active_o;
  logic issue_o;
  logic issue_replay_o;
  row_cmd_t row_cmd_o;
  col_issue_t col_issue_o;
  logic clear_o;
  logic drop_o;
  logic ack_valid_o;
  row_cmd_t ack_row_o;
  col_issue_t ack_col_o;
  logic unacked_o;
  logic [15:0] replay_count_o;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // the scheduler's cycles, held while the recovery runs, with a few bits of each to tell
  // them apart
  row_cmd_t orig_row_i;
  col_issue_t orig_col_i;
  logic orig_valid;

  always_comb begin
    orig_row_i      = '0;
    orig_row_i.op   = orig_row_op_i;
    orig_row_i.bank = MAX_BANK_W'(orig_row_bank_i);
    orig_row_i.row  = MAX_ROW_W'(orig_row_row_i);
    orig_col_i      = '0;
    orig_col_i.op   = orig_col_op_i;
    orig_col_i.bank = MAX_BANK_W'(orig_col_bank_i);
    orig_col_i.col  = COL_W'(orig_col_tag_i);
  end

  logic orig_pd_q;
  logic orig_sr_q;

  assign orig_valid = !active_o && (orig_row_i.op != ROW_NOP || orig_col_i.op != COL_NOP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orig_pd_q <= 1'b0;
      orig_sr_q <= 1'b0;
    end else if (orig_valid) begin
      if (orig_row_i.op == ROW_PDE) orig_pd_q <= 1'b1;
      if (orig_row_i.op == ROW_PDX) orig_pd_q <= 1'b0;
      if (orig_row_i.op == ROW_SRE) orig_sr_q <= 1'b1;
      if (orig_row_i.op == ROW_SRX) orig_sr_q <= 1'b0;
    end
  end

  // A reset in the first cycle only. In power-down or self-refresh the scheduler sends nothing
  // but the exit, as the tracker allows. No forwarded burst is skipped, because the read
  // return counts only forwards that the buffer holds, which is not modelled here. With
  // MAX_ERRORS set, errors stop after that many recoveries, which lets a deeper bound reach
  // the end of the recovery that follows the last one.
  always_comb begin
    assume (rst_ni == started_q);
    if (MAX_ERRORS != 0 && replay_count_o >= 16'(MAX_ERRORS)) assume (!par_err_i);
    assume (orig_row_i.op inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_PREA, ROW_REF, ROW_REFPB,
                                  ROW_MRS, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX});
    assume (orig_col_i.op inside {COL_NOP, COL_RD, COL_RDA, COL_WR, COL_WRA, COL_FWD});
    if (orig_pd_q) assume (orig_row_i.op inside {ROW_NOP, ROW_PDX});
    if (orig_sr_q) assume (orig_row_i.op inside {ROW_NOP, ROW_SRX});
    if (orig_pd_q || orig_sr_q) assume (orig_col_i.op == COL_NOP);
  end

  // command mux and the stages to the pins
  typedef struct packed {
    logic       orig;
    logic       replay;
    logic       recovery;
    row_cmd_t   row;
    col_issue_t col;
  } stage_t;

  stage_t choice;
  stage_t [PIPE-1:0] stage_q;
  stage_t pin;
  logic clear_q;

  always_comb begin
    choice          = '0;
    choice.orig     = orig_valid;
    choice.replay   = issue_o && issue_replay_o;
    choice.recovery = issue_o && !issue_replay_o;
    if (active_o) begin
      choice.row = row_cmd_o;
      choice.col = col_issue_o;
    end else if (orig_valid) begin
      choice.row = orig_row_i;
      choice.col = orig_col_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      clear_q <= 1'b0;
    end else begin
      stage_q[0] <= choice;
      for (int i = 1; i < PIPE; i++) stage_q[i] <= stage_q[i-1];
      clear_q <= clear_o;
    end
  end

  logic pipe_empty;

  assign pin = stage_q[PIPE-1];

  always_comb begin
    pipe_empty = 1'b1;
    for (int i = 0; i < PIPE; i++) begin
      if (stage_q[i].orig || stage_q[i].replay || stage_q[i].recovery) pipe_empty = 1'b0;
    end
  end

  bhm_replay #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS),
      .SKIP_W   (SKIP_W)
  ) u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .par_lat_i      (4'(PAR_LAT)),
      .chosen_op_i    (choice.row.op),
      .pin_row_i      (pin.row),
      .pin_col_i      (pin.col),
      .pin_entry_i    (pin.orig),
      .pin_replay_i   (pin.replay),
      .pin_clear_i    (clear_q),
      .pipe_empty_i   (pipe_empty),
      .par_err_i      (par_err_i),
      .act_ok_i       (act_ok_i),
      .pre_ok_i       (pre_ok_i),
      .rd_ok_i        (rd_ok_i),
      .wr_ok_i        (wr_ok_i),
      .refpb_ok_i     (refpb_ok_i),
      .prea_ok_i      (prea_ok_i),
      .ref_ok_i       (ref_ok_i),
      .mrs_ok_i       (mrs_ok_i),
      .pde_ok_i       (pde_ok_i),
      .pdx_ok_i       (pdx_ok_i),
      .sre_ok_i       (sre_ok_i),
      .srx_ok_i       (srx_ok_i),
      .rd_credit_ok_i (rd_credit_ok_i),
      .fwd_credit_ok_i(fwd_credit_ok_i),
      .skip_i         ('0),
      .active_o       (active_o),
      .active_next_o  (),
      .issue_o        (issue_o),
      .issue_replay_o (issue_replay_o),
      .row_cmd_o      (row_cmd_o),
      .col_issue_o    (col_issue_o),
      .clear_o        (clear_o),
      .drop_o         (drop_o),
      .ack_valid_o    (ack_valid_o),
      .ack_row_o      (ack_row_o),
      .ack_col_o      (ack_col_o),
      .unacked_o      (unacked_o),
      .replay_count_o (replay_count_o)
  );

  bhm_replay_check #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pin_row_i     (pin.row),
      .pin_col_i     (pin.col),
      .pin_entry_i   (pin.orig),
      .active_o      (active_o),
      .issue_o       (issue_o),
      .issue_replay_o(issue_replay_o),
      .row_cmd_o     (row_cmd_o),
      .col_issue_o   (col_issue_o),
      .ack_valid_o   (ack_valid_o),
      .ack_row_o     (ack_row_o),
      .ack_col_o     (ack_col_o),
      .replay_count_o(replay_count_o),
      .track_i       (track_i)
  );

  // a replayed cycle acknowledged, a second error, a cycle replayed after it and the end of
  // that recovery are reachable
  logic replay_acked_q;
  logic second_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) replay_acked_q <= 1'b0;
    else if (ack_valid_o && replay_count_o != '0) replay_acked_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) second_replay_q <= 1'b0;
    else if (replay_count_o == 16'd2 && issue_o && issue_replay_o) second_replay_q <= 1'b1;
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (replay_acked_q);
      cover (replay_count_o == 16'd2);
      cover (replay_count_o == 16'd2 && issue_o && issue_replay_o);
      cover (replay_count_o == 16'd2 && second_replay_q && !active_o);
    end
  end

  logic unused;
  assign unused = ^{drop_o, unacked_o};

endmodule
