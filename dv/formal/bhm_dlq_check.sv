`include "bhm_assert.svh"

module bhm_dlq_check
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14,

    // follow the row of the first push after reset rather than key_i
    parameter bit FIRST_PUSH = 1'b1,

    parameter int unsigned DEPTH = DLQ_DEPTH,

    // check the offer too; the proof at a reduced depth leaves it out, because the deadline
    // counters in its cone slow that proof down
    parameter bit OFFER = 1'b1,

    localparam int unsigned BANK_W  = $clog2(NUM_BANKS),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      push_valid_i,
    input weak_row_t                                 push_row_i,
    input logic                                      push_ready_o,
    input logic        [NUM_BANKS-1:0]               bank_open_i,
    input logic        [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_i,
    input row_cmd_t                                  ack_row_cmd_i,
    input logic                                      req_valid_o,
    input row_cmd_t                                  req_cmd_o,
    input logic                                      req_gnt_i,
    input logic                                      empty_o,
    input dlq_status_t                               status_o,
    input logic        [   BANK_W-1:0]               key_bank_i,
    input logic        [ ROW_BITS-1:0]               key_row_i
);

  logic push_take;
  logic [BANK_W-1:0] push_bank;
  logic [ROW_BITS-1:0] push_row;
  logic push_open;
  logic ack_act;
  logic [COUNT_W-1:0] count;

  assign push_take = push_valid_i && push_ready_o;
  assign push_bank = push_row_i.bank[BANK_W-1:0];
  assign push_row = push_row_i.row[ROW_BITS-1:0];
  assign ack_act = ack_row_cmd_i.op == ROW_ACT;
  assign count = COUNT_W'(status_o.count);

  // an open row, or one activated in the same cycle, takes no entry
  assign push_open = (bank_open_i[push_bank] && open_row_i[push_bank] == push_row) ||
      (ack_act && ack_row_cmd_i.bank[BANK_W-1:0] == push_bank &&
       ack_row_cmd_i.row[ROW_BITS-1:0] == push_row);

  // followed row
  logic have_key_q;
  logic [BANK_W-1:0] key_bank_q;
  logic [ROW_BITS-1:0] key_row_q;
  logic [BANK_W-1:0] key_bank;
  logic [ROW_BITS-1:0] key_row;
  logic key_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_key_q <= 1'b0;
      key_bank_q <= '0;
      key_row_q  <= '0;
    end else if (!have_key_q && push_take) begin
      have_key_q <= 1'b1;
      key_bank_q <= push_bank;
      key_row_q  <= push_row;
    end
  end

  always_comb begin
    key_valid = 1'b1;
    key_bank  = key_bank_i;
    key_row   = key_row_i;
    if (FIRST_PUSH) begin
      key_valid = have_key_q || push_take;
      key_bank  = have_key_q ? key_bank_q : push_bank;
      key_row   = have_key_q ? key_row_q : push_row;
    end
  end

  logic key_push;
  logic key_ack;
  logic key_offer;
  logic key_issue;
  logic key_ack_q;

  assign key_push = key_valid && push_take && !push_open && push_bank == key_bank &&
      push_row == key_row;
  assign key_ack = key_valid && ack_act && ack_row_cmd_i.bank[BANK_W-1:0] == key_bank &&
      ack_row_cmd_i.row[ROW_BITS-1:0] == key_row;
  assign key_offer = key_valid && req_valid_o && req_cmd_o.op == ROW_ACT &&
      req_cmd_o.bank == MAX_BANK_W'(key_bank) && req_cmd_o.row == MAX_ROW_W'(key_row);
  // The grant comes from the scheduler's register and answers the offer of the previous
  // cycle, which names a retired entry when an acknowledgement came in that cycle or before.
  logic key_offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_offer_q <= 1'b0;
    else key_offer_q <= key_offer && !key_ack_q && !key_ack;
  end

  assign key_issue = key_offer_q && req_gnt_i;

  // entries of the followed row that have not retired, and of those the ones issued
  logic [COUNT_W-1:0] live_q;
  logic [COUNT_W-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '0;
      issued_q  <= '0;
      key_ack_q <= 1'b0;
    end else begin
      key_ack_q <= key_ack;
      if (key_ack) begin
        live_q   <= '0;
        issued_q <= '0;
      end else begin
        live_q   <= live_q + COUNT_W'(key_push);
        issued_q <= issued_q + COUNT_W'(key_issue);
      end
    end
  end

  // count of entries in use
  logic [COUNT_W-1:0] count_q;
  logic push_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      push_take_q <= 1'b0;
    end else begin
      count_q     <= count;
      push_take_q <= push_take;
    end
  end

  `BHM_ASSERT(DlqCountInRange, count <= COUNT_W'(DEPTH))
  `BHM_ASSERT(DlqReady, push_ready_o == (count < COUNT_W'(DEPTH)))
  `BHM_ASSERT(DlqEmpty, empty_o == (count == '0))
  `BHM_ASSERT(DlqCountStep, count <= count_q || (push_take_q && count == count_q + 1'b1))

  // an entry that has not retired is in use
  `BHM_ASSERT(DlqLiveInUse, live_q == '0 || count >= live_q)

  // only an entry that has neither retired nor been issued is offered. An acknowledgement
  // reaches the offer a cycle late, so the offer in that cycle names a retired entry and its
  // grant issues none of the live ones.
  if (OFFER) begin : g_offer
    `BHM_ASSERT(DlqOfferLive, !key_offer || key_ack_q || live_q > issued_q)
  end

endmodule
