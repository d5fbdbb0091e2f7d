`include "bhm_assert.svh"

module bhm_axi_split
  import bhm_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // address channel
    input  logic [  AXI_ID_W-1:0] ax_id_i,
    input  logic [AXI_ADDR_W-1:0] ax_addr_i,
    input  logic [           7:0] ax_len_i,
    input  logic [           2:0] ax_size_i,
    input  logic [           1:0] ax_burst_i,
    input  logic                  ax_valid_i,
    output logic                  ax_ready_o,
    output logic [           8:0] taken_lines_o,

    // one line per cycle
    output logic                   line_valid_o,
    input  logic                   line_ready_i,
    output logic [   AXI_ID_W-1:0] line_id_o,
    output logic [LINE_ADDR_W-1:0] line_addr_o,
    output logic [            8:0] line_beats_o,
    output logic                   line_last_o
);

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned LINE_BEATS_W = 7;
  localparam int unsigned WRAP_LINES_W = 4;
  localparam int unsigned WRAP_BYTES_W = 11;
  localparam int unsigned PAGE_LINES_W = 6;
  localparam int unsigned MAX_SIZE = 6;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned FRONT_DEPTH = 2;
  localparam int unsigned FRONT_COUNT_W = $clog2(FRONT_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]     id;
    logic [LINE_ADDR_W-1:0]  line_addr;
    logic [BEATS_W-1:0]      total;
    logic [BEATS_W-1:0]      first_cap;
    logic [LINE_BEATS_W-1:0] line_beats;
    logic                    wrap;
    logic [WRAP_LINES_W-1:0] wrap_mask;
  } burst_t;

  burst_t burst_in;
  burst_t burst;
  burst_t front_in;
  logic take;
  logic front_push;
  logic burst_full;
  logic burst_empty;
  logic burst_pop;
  logic [FRONT_COUNT_W-1:0] burst_count;

  logic [BEATS_W-1:0] total_beats;
  logic [LINE_BEATS_W-1:0] beats_per_line;
  logic [LINE_BEATS_W-1:0] start_beat;
  logic [WRAP_BYTES_W-1:0] wrap_bytes;
  logic single_line;

  // burst decode at the handshake
  always_comb begin
    total_beats = BEATS_W'(ax_len_i) + 1'b1;
    beats_per_line = LINE_BEATS_W'(LINE_BYTES) >> ax_size_i;
    start_beat = LINE_BEATS_W'(ax_addr_i[LINE_OFFSET_W-1:0]) >> ax_size_i;
    wrap_bytes = WRAP_BYTES_W'(ax_len_i[3:0] + 5'd1) << ax_size_i;
    single_line    = (ax_burst_i == AXI_BURST_FIXED) ||
                     ((ax_burst_i == AXI_BURST_WRAP) && (wrap_bytes <= WRAP_BYTES_W'(LINE_BYTES)));

    burst_in.id = ax_id_i;
    burst_in.line_addr = ax_addr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
    burst_in.total = total_beats;
    burst_in.first_cap = single_line ? total_beats : BEATS_W'(beats_per_line - start_beat);
    burst_in.line_beats = beats_per_line;
    burst_in.wrap = (ax_burst_i == AXI_BURST_WRAP);
    burst_in.wrap_mask = WRAP_LINES_W'((wrap_bytes >> LINE_OFFSET_W) - 1'b1);
  end

  // Lines of the burst on the address channel in the cycle before, one more
  // than the line offset of its last beat. The fields are registered in every
  // cycle, so no port reaches the count behind them.
  logic [LINE_OFFSET_W-1:0] taken_offset_q;
  logic [7:0] taken_len_q;
  logic [2:0] taken_size_q;
  logic [1:0] taken_burst_q;
  logic [WRAP_BYTES_W-1:0] taken_wrap_bytes;
  logic [LINE_BEATS_W-1:0] taken_start;
  logic [BEATS_W-1:0] taken_span;
  logic taken_single;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_offset_q <= '0;
      taken_len_q    <= '0;
      taken_size_q   <= '0;
      taken_burst_q  <= '0;
    end else begin
      taken_offset_q <= ax_addr_i[LINE_OFFSET_W-1:0];
      taken_len_q    <= ax_len_i;
      taken_size_q   <= ax_size_i;
      taken_burst_q  <= ax_burst_i;
    end
  end

  always_comb begin
    taken_wrap_bytes = WRAP_BYTES_W'(taken_len_q[3:0] + 5'd1) << taken_size_q;
    taken_single = (taken_burst_q == AXI_BURST_FIXED) ||
        ((taken_burst_q == AXI_BURST_WRAP) && (taken_wrap_bytes <= WRAP_BYTES_W'(LINE_BYTES)));
    taken_start = LINE_BEATS_W'(taken_offset_q) >> taken_size_q;
    taken_span = BEATS_W'(taken_start) + BEATS_W'(taken_len_q);
    taken_lines_o = taken_single ? BEATS_W'(1) :
        (taken_span >> (3'(LINE_OFFSET_W) - taken_size_q)) + 1'b1;
  end

  assign take = ax_valid_i && ax_ready_o;

  // Further bursts wait in a queue ahead of the two-entry FIFO, to keep the
  // queue's read mux off the split path. The queue has a power-of-two depth,
  // so that no pointer value reads past its end, and it fills only with more
  // than DEPTH bursts stored.
  if (DEPTH > FRONT_DEPTH) begin : g_ahead
    localparam int unsigned AHEAD_DEPTH = DEPTH;
    burst_t ahead;
    logic ahead_full;
    logic ahead_empty;
    logic ahead_push;
    logic ahead_pop;
    logic [$clog2(AHEAD_DEPTH+1)-1:0] unused_ahead_count;

    assign ahead_pop  = !ahead_empty && !burst_full;
    assign ahead_push = take && (!ahead_empty || burst_full);
    assign front_push = ahead_pop || (take && ahead_empty && !burst_full);
    assign front_in   = ahead_empty ? burst_in : ahead;

    // ready is held low while reset is asserted
    assign ax_ready_o = rst_ni && !ahead_full;

    bhm_fifo #(
        .WIDTH($bits(burst_t)),
        .DEPTH(AHEAD_DEPTH)
    ) u_ahead_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (ahead_push),
        .data_i (burst_in),
        .pop_i  (ahead_pop),
        .data_o (ahead),
        .full_o (ahead_full),
        .empty_o(ahead_empty),
        .count_o(unused_ahead_count)
    );

    `BHM_ASSERT_INIT(AheadPowerOfTwo, AHEAD_DEPTH == 2 ** $clog2(AHEAD_DEPTH))
    `BHM_ASSERT(FrontFilledFirst, !ahead_empty |-> !burst_empty)
  end else begin : g_direct
    assign front_push = take;
    assign front_in   = burst_in;
    assign ax_ready_o = rst_ni && !burst_full;
  end

  bhm_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(FRONT_DEPTH)
  ) u_burst_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (front_push),
      .data_i (front_in),
      .pop_i  (burst_pop),
      .data_o (burst),
      .full_o (burst_full),
      .empty_o(burst_empty),
      .count_o(burst_count)
  );

  logic in_burst_q;
  logic in_burst_d;
  logic [LINE_ADDR_W-1:0] line_addr_q;
  logic [LINE_ADDR_W-1:0] line_addr_d;
  logic [LINE_ADDR_W-1:0] tail_addr_q;
  logic [BEATS_W-1:0] remain_q;
  logic [BEATS_W-1:0] remain_d;

  logic [BEATS_W-1:0] remain;
  logic [BEATS_W-1:0] cap;
  logic last_line;
  logic [PAGE_LINES_W-1:0] page_next;
  logic [WRAP_LINES_W-1:0] wrap_next;
  logic [LINE_ADDR_W-1:0] next_addr;
  logic advance;

  // current line
  always_comb begin
    remain    = in_burst_q ? remain_q : burst.total;
    cap       = in_burst_q ? BEATS_W'(burst.line_beats) : burst.first_cap;
    last_line = (remain <= cap);
  end

  assign line_valid_o = !burst_empty;
  assign line_id_o    = burst.id;
  assign line_addr_o  = line_addr_q;
  assign line_beats_o = last_line ? remain : cap;
  assign line_last_o  = last_line;

  assign advance      = line_valid_o && line_ready_i;
  assign burst_pop    = advance && last_line;

  // next line, inside the 4 KB page or the wrap window
  always_comb begin
    page_next = line_addr_q[PAGE_LINES_W-1:0] + 1'b1;
    wrap_next = (line_addr_q[WRAP_LINES_W-1:0] & ~burst.wrap_mask) |
                (page_next[WRAP_LINES_W-1:0] & burst.wrap_mask);
    next_addr = {line_addr_q[LINE_ADDR_W-1:PAGE_LINES_W], page_next};
    if (burst.wrap) begin
      next_addr = {line_addr_q[LINE_ADDR_W-1:WRAP_LINES_W], wrap_next};
    end
  end

  always_comb begin
    in_burst_d = in_burst_q;
    remain_d   = remain_q;
    if (advance) begin
      in_burst_d = !last_line;
      remain_d   = remain - cap;
    end
  end

  // The current line's address is held in one register, to keep the FIFO's
  // read mux and the burst select off the address map. The FIFO holds two
  // bursts, so the one behind its head is the one pushed last.
  always_comb begin
    line_addr_d = line_addr_q;
    if (advance && !last_line) begin
      line_addr_d = next_addr;
    end else if (burst_pop && burst_count == FRONT_COUNT_W'(FRONT_DEPTH)) begin
      line_addr_d = tail_addr_q;
    end else if ((burst_pop || burst_empty) && front_push) begin
      line_addr_d = front_in.line_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q  <= 1'b0;
      line_addr_q <= '0;
      tail_addr_q <= '0;
      remain_q    <= '0;
    end else begin
      in_burst_q  <= in_burst_d;
      line_addr_q <= line_addr_d;
      if (front_push) tail_addr_q <= front_in.line_addr;
      remain_q <= remain_d;
    end
  end

  // address channel rules
  `BHM_ASSERT(AxValidHeld, ax_valid_i && !ax_ready_o |=> ax_valid_i)
  `BHM_ASSERT(AxPayloadStable, ax_valid_i && !ax_ready_o |=> $stable({ax_id_i, ax_addr_i, ax_len_i,
                                                                      ax_size_i, ax_burst_i}))
  `BHM_ASSERT(AxSizeLegal, ax_valid_i |-> ax_size_i <= 3'(MAX_SIZE))
  `BHM_ASSERT(AxBurstLegal, ax_valid_i |-> ax_burst_i != 2'd3)
  `BHM_ASSERT(
      AxWrapLenLegal,
      ax_valid_i && ax_burst_i == AXI_BURST_WRAP |-> ax_len_i == 8'd1 || ax_len_i == 8'd3 || ax_len_i == 8'd7 || ax_len_i == 8'd15)
  `BHM_ASSERT(
      AxWrapAligned,
      ax_valid_i && ax_burst_i == AXI_BURST_WRAP |-> (ax_addr_i[LINE_OFFSET_W-1:0] & ~(6'h3f << ax_size_i)) == '0)
  `BHM_ASSERT(AxFixedLenLegal, ax_valid_i && ax_burst_i == AXI_BURST_FIXED |-> ax_len_i < 8'd16)
  `BHM_ASSERT(
      AxIncrInPage,
      ax_valid_i && ax_burst_i == AXI_BURST_INCR |-> ({1'b0, ax_addr_i[11:0] & (12'hfff << ax_size_i)} + (13'(ax_len_i) + 13'd1 << ax_size_i)) <= 13'(PAGE_BYTES))

  // line handshake
  `BHM_ASSERT(LineValidHeld, line_valid_o && !line_ready_i |=> line_valid_o)
  `BHM_ASSERT(LinePayloadStable, line_valid_o && !line_ready_i |=> $stable
                                 ({line_id_o, line_addr_o, line_beats_o, line_last_o}))
  `BHM_ASSERT(LineAddrAtHead, line_valid_o && !in_burst_q |-> line_addr_q == burst.line_addr)
  `BHM_ASSERT(LineBeatsNonZero, line_valid_o |-> line_beats_o != '0)
  `BHM_ASSERT_KNOWN(LineValidKnown, line_valid_o)

endmodule
