`include "bhm_assert.svh"

module fv_dlq
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS = 2,
    parameter  int unsigned ROW_BITS  = 1,
    parameter  int unsigned DEPTH     = DLQ_DEPTH,
    parameter  bit          OFFER     = 1'b1,
    localparam int unsigned BANK_W    = $clog2(NUM_BANKS)
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic      [RET_TIME_W-1:0]               window_i,
    input logic      [RET_TIME_W-1:0]               urgent_i,
    input logic      [RET_TIME_W-1:0]               soon_i,
    input logic                                     push_valid_i,
    input weak_row_t                                push_row_i,
    input logic      [ NUM_BANKS-1:0]               bank_open_i,
    input logic      [ NUM_BANKS-1:0][ROW_BITS-1:0] open_row_i,
    input logic      [ NUM_BANKS-1:0]               bank_busy_i,
    input logic      [ NUM_BANKS-1:0]               bank_ready_i,
    input row_cmd_t                                 ack_row_cmd_i,
    input logic                                     req_gnt_i,
    input logic      [    BANK_W-1:0]               key_bank_i,
    input logic      [  ROW_BITS-1:0]               key_row_i
);

  logic push_ready_o;
  logic req_valid_o;
  row_cmd_t req_cmd_o;
  logic req_urgent_o;
  logic req_high_o;
  logic empty_o;
  logic soon_o;
  logic missed_o;
  dlq_status_t status_o;
  logic started_q = 1'b0;
  logic [BANK_W-1:0] key_bank_q;
  logic [ROW_BITS-1:0] key_row_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    key_bank_q <= key_bank_i;
    key_row_q  <= key_row_i;
  end

  // The followed row stays the same, and only a request is granted. The grant comes from the
  // scheduler's register and answers the request of the previous cycle, and the scheduler
  // masks the ACT or PRE of a bank whose command is in flight, so a request of the same bank
  // is not granted in the next cycle.
  logic                  shown_q = 1'b0;
  logic                  gnt_q = 1'b0;
  logic [MAX_BANK_W-1:0] shown_bank_q = '0;
  logic [MAX_BANK_W-1:0] gnt_bank_q = '0;

  always_ff @(posedge clk_i) begin
    shown_q      <= rst_ni && req_valid_o;
    shown_bank_q <= req_cmd_o.bank;
    gnt_q        <= req_gnt_i;
    gnt_bank_q   <= shown_bank_q;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) assume (key_bank_i == key_bank_q && key_row_i == key_row_q);
    assume (!req_gnt_i || shown_q);
    assume (!(req_gnt_i && gnt_q && shown_bank_q == gnt_bank_q));
  end

  // a full queue is reachable
  always_comb begin
    if (started_q && rst_ni) cover (!push_ready_o);
  end

  bhm_dlq #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS),
      .DEPTH    (DEPTH)
  ) u_dlq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .window_i     (window_i),
      .urgent_i     (urgent_i),
      .soon_i       (soon_i),
      .push_valid_i (push_valid_i),
      .push_row_i   (push_row_i),
      .push_ready_o (push_ready_o),
      .bank_open_i  (bank_open_i),
      .open_row_i   (open_row_i),
      .bank_busy_i  (bank_busy_i),
      .bank_ready_i (bank_ready_i),
      .ack_row_cmd_i(ack_row_cmd_i),
      .req_valid_o  (req_valid_o),
      .req_cmd_o    (req_cmd_o),
      .req_urgent_o (req_urgent_o),
      .req_high_o   (req_high_o),
      .req_gnt_i    (req_gnt_i),
      .empty_o      (empty_o),
      .soon_o       (soon_o),
      .missed_o     (missed_o),
      .status_o     (status_o)
  );

  bhm_dlq_check #(
      .NUM_BANKS (NUM_BANKS),
      .ROW_BITS  (ROW_BITS),
      .FIRST_PUSH(1'b0),
      .DEPTH     (DEPTH),
      .OFFER     (OFFER)
  ) u_check (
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
      .key_bank_i   (key_bank_i),
      .key_row_i    (key_row_i)
  );

endmodule
