`include "bhm_assert.svh"

module bhm_sb_rx
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [3:0] sb_data_i,
    input logic       sb_strobe_i,

    // the next good frame sets the expected sequence number
    input logic resync_i,

    output logic      frame_valid_o,
    output weak_row_t frame_o,
    output logic      crc_err_o,
    output logic      seq_gap_o,
    output logic      idle_o
);

  localparam int unsigned COUNT_W = $clog2(SB_NIBBLES);
  localparam int unsigned HEADER_NIBBLES = SB_NIBBLES - 2;
  localparam int unsigned HEADER_W = 4 * HEADER_NIBBLES;
  localparam int unsigned GAP_MAX = 4;
  localparam int unsigned GAP_W = $clog2(GAP_MAX + 1);
  localparam logic [3:0] FRAME_SYNC = 4'b1010;
  localparam logic [3:0] FRAME_TYPE_WEAK = 4'b0001;
  localparam logic [7:0] CRC_POLY = 8'h07;

  // one nibble, most significant bit first
  function automatic logic [7:0] crc_nibble(logic [7:0] crc, logic [3:0] nibble);
    logic [7:0] next;
    next = crc;
    for (int i = 3; i >= 0; i--) begin
      next = (next[7] ^ nibble[i]) ? ({next[6:0], 1'b0} ^ CRC_POLY) : {next[6:0], 1'b0};
    end
    return next;
  endfunction

  logic                busy_q;
  logic                busy_d;
  logic [ COUNT_W-1:0] count_q;
  logic [ COUNT_W-1:0] count_d;
  logic [   GAP_W-1:0] gap_q;
  logic [   GAP_W-1:0] gap_d;
  logic [         7:0] crc_q;
  logic [         7:0] crc_d;
  logic [HEADER_W-1:0] header_q;
  logic [HEADER_W-1:0] header_d;

  // frame assembly
  logic                last_nibble;
  logic                gap_out;
  logic [         7:0] crc_next;

  assign crc_next    = crc_nibble(busy_q ? crc_q : 8'h00, sb_data_i);
  assign last_nibble = busy_q && sb_strobe_i && count_q == COUNT_W'(SB_NIBBLES - 1);
  assign gap_out     = busy_q && !sb_strobe_i && gap_q == GAP_W'(GAP_MAX);

  always_comb begin
    busy_d   = busy_q;
    count_d  = count_q;
    gap_d    = gap_q;
    crc_d    = crc_q;
    header_d = header_q;
    if (sb_strobe_i) begin
      busy_d  = !last_nibble;
      count_d = busy_q ? count_q + 1'b1 : COUNT_W'(1);
      gap_d   = '0;
      crc_d   = crc_next;
      if (!busy_q || count_q < COUNT_W'(HEADER_NIBBLES)) begin
        header_d = {header_q[HEADER_W-5:0], sb_data_i};
      end
    end else if (busy_q) begin
      if (gap_out) busy_d = 1'b0;
      else gap_d = gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      count_q  <= '0;
      gap_q    <= '0;
      crc_q    <= '0;
      header_q <= '0;
    end else begin
      busy_q   <= busy_d;
      count_q  <= count_d;
      gap_q    <= gap_d;
      crc_q    <= crc_d;
      header_q <= header_d;
    end
  end

  // frame check; the remainder over the whole frame, CRC included, is zero
  logic [3:0] sync;
  logic [3:0] frame_type;
  logic [7:0] seq;
  logic       good;
  logic       bad;

  assign sync = header_q[HEADER_W-1-:4];
  assign frame_type = header_q[HEADER_W-5-:4];
  assign seq = header_q[31:24];
  assign good       = last_nibble && crc_next == 8'h00 && sync == FRAME_SYNC &&
      frame_type == FRAME_TYPE_WEAK;
  assign bad = (last_nibble && !good) || gap_out;

  // expected sequence number
  logic [7:0] expected_q;
  logic       expected_valid_q;
  logic       gap_event;

  assign gap_event = good && expected_valid_q && seq != expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q       <= '0;
      expected_valid_q <= 1'b0;
    end else begin
      if (good) begin
        expected_q       <= seq + 8'd1;
        expected_valid_q <= 1'b1;
      end
      if (resync_i) expected_valid_q <= 1'b0;
    end
  end

  // events
  logic      frame_valid_q;
  weak_row_t frame_q;
  logic      crc_err_q;
  logic      seq_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
      frame_q       <= '0;
      crc_err_q     <= 1'b0;
      seq_gap_q     <= 1'b0;
    end else begin
      frame_valid_q <= good;
      crc_err_q     <= bad;
      seq_gap_q     <= gap_event;
      if (good) frame_q <= '{bank: header_q[23:19], row: header_q[15:0]};
    end
  end

  assign frame_valid_o = frame_valid_q;
  assign frame_o       = frame_q;
  assign crc_err_o     = crc_err_q;
  assign seq_gap_o     = seq_gap_q;
  assign idle_o        = !busy_q;

  logic unused_reserved;
  assign unused_reserved = ^header_q[18:16];

  `BHM_ASSERT(CountInRange, busy_q |-> count_q < COUNT_W'(SB_NIBBLES))
  `BHM_ASSERT(GapInRange, gap_q <= GAP_W'(GAP_MAX))
  `BHM_ASSERT(OneEventPerFrame, !(frame_valid_o && crc_err_o))
  `BHM_ASSERT(GapOnlyWithFrame, seq_gap_o |-> frame_valid_o)
  `BHM_ASSERT(FrameSpacing, frame_valid_o |=> !frame_valid_o [* (SB_NIBBLES - 1)])
  `BHM_ASSERT_KNOWN(FrameValidKnown, frame_valid_o)
  `BHM_COVER(GapDiscard, gap_out)
  `BHM_COVER(SequenceGap, gap_event)

endmodule
