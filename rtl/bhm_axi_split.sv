`include "bhm_assert.svh"

module bhm_axi_split
  import bhm_pkg::*;
(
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
  logic burst_full;
  logic burst_empty;
  logic burst_pop;
  logic [1:0] unused_burst_count;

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

  bhm_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(2)
  ) u_burst_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (ax_valid_i && ax_ready_o),
      .data_i (burst_in),
      .pop_i  (burst_pop),
      .data_o (burst),
      .full_o (burst_full),
      .empty_o(burst_empty),
      .count_o(unused_burst_count)
  );

  // ready is held low while reset is asserted
  assign ax_ready_o = rst_ni && !burst_full;

  logic in_burst_q;
  logic in_burst_d;
  logic [LINE_ADDR_W-1:0] cur_addr_q;
  logic [LINE_ADDR_W-1:0] cur_addr_d;
  logic [BEATS_W-1:0] remain_q;
  logic [BEATS_W-1:0] remain_d;

  logic [LINE_ADDR_W-1:0] line_addr;
  logic [BEATS_W-1:0] remain;
  logic [BEATS_W-1:0] cap;
  logic last_line;
  logic [PAGE_LINES_W-1:0] page_next;
  logic [WRAP_LINES_W-1:0] wrap_next;
  logic [LINE_ADDR_W-1:0] next_addr;
  logic advance;

  // current line
  always_comb begin
    line_addr = in_burst_q ? cur_addr_q : burst.line_addr;
    remain    = in_burst_q ? remain_q : burst.total;
    cap       = in_burst_q ? BEATS_W'(burst.line_beats) : burst.first_cap;
    last_line = (remain <= cap);
  end

  assign line_valid_o = !burst_empty;
  assign line_id_o    = burst.id;
  assign line_addr_o  = line_addr;
  assign line_beats_o = last_line ? remain : cap;
  assign line_last_o  = last_line;

  assign advance      = line_valid_o && line_ready_i;
  assign burst_pop    = advance && last_line;

  // next line, inside the 4 KB page or the wrap window
  always_comb begin
    page_next = line_addr[PAGE_LINES_W-1:0] + 1'b1;
    wrap_next = (line_addr[WRAP_LINES_W-1:0] & ~burst.wrap_mask) |
                (page_next[WRAP_LINES_W-1:0] & burst.wrap_mask);
    next_addr = {line_addr[LINE_ADDR_W-1:PAGE_LINES_W], page_next};
    if (burst.wrap) begin
      next_addr = {line_addr[LINE_ADDR_W-1:WRAP_LINES_W], wrap_next};
    end
  end

  always_comb begin
    in_burst_d = in_burst_q;
    cur_addr_d = cur_addr_q;
    remain_d   = remain_q;
    if (advance) begin
      in_burst_d = !last_line;
      cur_addr_d = next_addr;
      remain_d   = remain - cap;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      cur_addr_q <= '0;
      remain_q   <= '0;
    end else begin
      in_burst_q <= in_burst_d;
      cur_addr_q <= cur_addr_d;
      remain_q   <= remain_d;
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
  `BHM_ASSERT(LineBeatsNonZero, line_valid_o |-> line_beats_o != '0)
  `BHM_ASSERT_KNOWN(LineValidKnown, line_valid_o)

endmodule
