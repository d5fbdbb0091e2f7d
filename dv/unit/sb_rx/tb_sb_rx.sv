`include "bhm_assert.svh"

module tb_sb_rx;
  timeunit 1ns; timeprecision 1ps;

  import bhm_pkg::*;

  localparam int FRAME_BITS = 4 * SB_NIBBLES;
  localparam int GAPS_ALLOWED = 4;
  localparam logic [3:0] SYNC = 4'b1010;
  localparam logic [3:0] TYPE_WEAK = 4'b0001;
  localparam logic [7:0] POLY = 8'h07;
  localparam int RANDOM_CYCLES = 20000;

  logic            clk_i = 1'b0;
  logic            rst_ni = 1'b0;
  logic      [3:0] sb_data_i = '0;
  logic            sb_strobe_i = 1'b0;
  logic            resync_i = 1'b0;
  logic            frame_valid_o;
  weak_row_t       frame_o;
  logic            crc_err_o;
  logic            seq_gap_o;
  logic            idle_o;

  always #1.25 clk_i = ~clk_i;

  bhm_sb_rx dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sb_data_i    (sb_data_i),
      .sb_strobe_i  (sb_strobe_i),
      .resync_i     (resync_i),
      .frame_valid_o(frame_valid_o),
      .frame_o      (frame_o),
      .crc_err_o    (crc_err_o),
      .seq_gap_o    (seq_gap_o),
      .idle_o       (idle_o)
  );

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // CRC-8 over a bit string, one bit at a time, most significant bit first
  function automatic logic [7:0] crc8(logic [1023:0] bits, int unsigned count);
    logic [7:0] crc;
    logic feedback;
    crc = 8'h00;
    for (int i = int'(count) - 1; i >= 0; i--) begin
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ POLY;
    end
    return crc;
  endfunction

  typedef struct packed {
    logic [3:0]  sync;
    logic [3:0]  kind;
    logic [7:0]  seq;
    logic [4:0]  bank;
    logic [2:0]  zero;
    logic [15:0] row;
  } header_t;

  function automatic logic [FRAME_BITS-1:0] make_frame(header_t header);
    return {header, crc8(1024'(header), 40)};
  endfunction

  function automatic header_t weak_header(logic [7:0] seq);
    header_t header;
    header.sync = SYNC;
    header.kind = TYPE_WEAK;
    header.seq  = seq;
    header.bank = 5'($urandom());
    header.zero = 3'b000;
    header.row  = 16'($urandom());
    return header;
  endfunction

  // reference receiver, stepped once per rising edge with the inputs seen there
  typedef struct {
    bit                    in_frame;
    int unsigned           nibbles;
    int unsigned           gap;
    logic [FRAME_BITS-1:0] bits;
    bit                    expected_valid;
    logic [7:0]            expected;
    bit                    frame_valid;
    weak_row_t             frame;
    bit                    crc_err;
    bit                    seq_gap;
  } model_t;

  model_t model;

  function automatic void model_reset();
    model.in_frame = 1'b0;
    model.nibbles = 0;
    model.gap = 0;
    model.bits = '0;
    model.expected_valid = 1'b0;
    model.expected = '0;
    model.frame_valid = 1'b0;
    model.frame = '0;
    model.crc_err = 1'b0;
    model.seq_gap = 1'b0;
  endfunction

  function automatic void model_frame_end();
    header_t header;
    logic [7:0] crc;
    header = model.bits[FRAME_BITS-1:8];
    crc = model.bits[7:0];
    if (header.sync == SYNC && header.kind == TYPE_WEAK && crc8(1024'(header), 40) == crc) begin
      model.frame_valid    = 1'b1;
      model.frame.bank     = MAX_BANK_W'(header.bank);
      model.frame.row      = MAX_ROW_W'(header.row);
      model.seq_gap        = model.expected_valid && header.seq != model.expected;
      model.expected       = header.seq + 8'd1;
      model.expected_valid = 1'b1;
    end else begin
      model.crc_err = 1'b1;
    end
  endfunction

  function automatic void model_step(logic strobe, logic [3:0] data, logic resync);
    bit last;
    model.frame_valid = 1'b0;
    model.crc_err = 1'b0;
    model.seq_gap = 1'b0;
    last = 1'b0;
    if (strobe) begin
      if (!model.in_frame) begin
        model.in_frame = 1'b1;
        model.nibbles  = 0;
      end
      model.bits = {model.bits[FRAME_BITS-5:0], data};
      model.nibbles++;
      model.gap = 0;
      if (model.nibbles == SB_NIBBLES) begin
        last = 1'b1;
        model.in_frame = 1'b0;
        model_frame_end();
      end
    end else if (model.in_frame) begin
      model.gap++;
      if (model.gap == GAPS_ALLOWED + 1) begin
        model.in_frame = 1'b0;
        model.crc_err  = 1'b1;
      end
    end
    if (resync) begin
      if (last) fail("stimulus error: resync in the cycle of a last nibble");
      model.expected_valid = 1'b0;
    end
  endfunction

  // event counts, cleared at the start of each case
  int frames_seen = 0;
  int crc_seen = 0;
  int gaps_seen = 0;
  int compared = 0;
  int frames_total = 0;
  int crc_total = 0;
  int gaps_total = 0;
  int discards_total = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model_reset();
    end else begin
      compared++;
      if (frame_valid_o !== model.frame_valid || crc_err_o !== model.crc_err ||
          seq_gap_o !== model.seq_gap || idle_o !== !model.in_frame) begin
        fail($sformatf(
             "%0t: frame_valid %b crc_err %b seq_gap %b idle %b, the model has %b %b %b %b",
             $time,
             frame_valid_o,
             crc_err_o,
             seq_gap_o,
             idle_o,
             model.frame_valid,
             model.crc_err,
             model.seq_gap,
             !model.in_frame
             ));
      end
      if (model.frame_valid && frame_o !== model.frame) begin
        fail($sformatf(
             "%0t: frame bank %0d row %h, expected bank %0d row %h",
             $time,
             frame_o.bank,
             frame_o.row,
             model.frame.bank,
             model.frame.row
             ));
      end
      if (frame_valid_o === 1'b1) frames_seen++;
      if (crc_err_o === 1'b1) crc_seen++;
      if (seq_gap_o === 1'b1) gaps_seen++;
      if (model.crc_err && model.gap == GAPS_ALLOWED + 1) discards_total++;
      model_step(sb_strobe_i, sb_data_i, resync_i);
    end
  end

  // drive one cycle
  task automatic drive(logic strobe, logic [3:0] data = '0, logic resync = 1'b0);
    sb_strobe_i <= strobe;
    sb_data_i   <= strobe ? data : 4'($urandom());
    resync_i    <= resync;
    @(posedge clk_i);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) drive(1'b0);
  endtask

  // nibble k goes out after gaps[k] cycles without a strobe; nibbles past count are not sent
  int unsigned no_gaps[SB_NIBBLES] = '{default: 0};

  task automatic send(logic [FRAME_BITS-1:0] frame, int unsigned gaps[SB_NIBBLES],
                      int unsigned count);
    for (int k = 0; k < int'(count); k++) begin
      idle(gaps[k]);
      drive(1'b1, frame[FRAME_BITS-1-4*k-:4]);
    end
  endtask

  task automatic send_good(logic [7:0] seq);
    send(make_frame(weak_header(seq)), no_gaps, SB_NIBBLES);
  endtask

  task automatic begin_case();
    idle(3);
    frames_seen = 0;
    crc_seen = 0;
    gaps_seen = 0;
  endtask

  task automatic end_case(string name, int frames, int crc, int gaps);
    idle(3);
    $display("%s: %0d frames, %0d CRC errors, %0d sequence gaps", name, frames_seen, crc_seen,
             gaps_seen);
    if (frames_seen != frames || crc_seen != crc || gaps_seen != gaps) begin
      fail($sformatf(
           "%s: %0d frames, %0d CRC errors and %0d sequence gaps, expected %0d, %0d and %0d",
           name,
           frames_seen,
           crc_seen,
           gaps_seen,
           frames,
           crc,
           gaps
           ));
    end
    frames_total += frames_seen;
    crc_total += crc_seen;
    gaps_total += gaps_seen;
  endtask

  task automatic apply_reset();
    sb_strobe_i <= 1'b0;
    resync_i    <= 1'b0;
    #0.3ns;
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #0.3ns;
    rst_ni = 1'b1;
    @(posedge clk_i);
  endtask

  // one frame with a strobe gap of the given length before nibble k, and the cycle its event
  // must come in
  task automatic gap_before(int unsigned k, int unsigned length, logic [7:0] seq);
    int unsigned gaps[SB_NIBBLES];
    gaps = '{default: 0};
    gaps[k] = length;
    send(make_frame(weak_header(seq)), gaps, SB_NIBBLES);
  endtask

  // a frame cut after count nibbles by five cycles without a strobe; the CRC error comes in the
  // cycle after the fifth
  task automatic discard_after(int unsigned count, logic [7:0] seq);
    send(make_frame(weak_header(seq)), no_gaps, count);
    repeat (GAPS_ALLOWED) begin
      drive(1'b0);
      @(negedge clk_i);
      if (crc_err_o !== 1'b0 || idle_o !== 1'b0) begin
        fail($sformatf("frame of %0d nibbles ended early", count));
      end
    end
    drive(1'b0);
    @(negedge clk_i);
    if (crc_err_o !== 1'b1 || idle_o !== 1'b1) begin
      fail($sformatf("no discard in the cycle after the fifth gap cycle, after %0d nibbles", count
           ));
    end
  endtask

  initial begin
    logic [7:0] seq;
    header_t header;
    logic [FRAME_BITS-1:0] frame;
    logic [1023:0] check;

    // CRC-8 with polynomial 07 and initial value zero gives F4 over the nine ASCII digits
    check = '0;
    check[71:0] = "123456789";
    if (crc8(check, 72) !== 8'hF4) fail($sformatf("reference CRC-8 gives %h", crc8(check, 72)));

    model_reset();
    apply_reset();

    // the first good frame after reset sets the expected number
    begin_case();
    if (idle_o !== 1'b1) fail("receiver not idle after reset");
    seq = 8'($urandom());
    send_good(seq);
    send_good(seq + 1);
    idle(1);
    send_good(seq + 2);
    end_case("first after reset", 3, 0, 0);

    // a number out of order is a gap and is still delivered, and the next one follows it
    begin_case();
    seq = seq + 8'd5;
    send_good(seq);
    send_good(seq + 1);
    send_good(seq + 1);
    send_good(seq + 2);
    end_case("sequence gap", 4, 0, 2);

    // modulo 256
    begin_case();
    send_good(8'd254);
    send_good(8'd255);
    send_good(8'd0);
    send_good(8'd1);
    end_case("sequence wrap", 4, 0, 1);
    seq = 8'd2;

    // every single-bit error, in every field and in the CRC, is a CRC error and leaves the
    // expected number alone
    begin_case();
    for (int b = 0; b < FRAME_BITS; b++) begin
      frame = make_frame(weak_header(seq));
      frame[b] = ~frame[b];
      send(frame, no_gaps, SB_NIBBLES);
      idle($urandom_range(2));
    end
    send_good(seq);
    end_case("single-bit errors", 1, FRAME_BITS, 0);
    seq++;

    // a wrong sync or type fails with a correct CRC
    begin_case();
    for (int v = 0; v < 16; v++) begin
      header = weak_header(seq);
      if (4'(v) != SYNC) begin
        header.sync = 4'(v);
        send(make_frame(header), no_gaps, SB_NIBBLES);
      end
      header = weak_header(seq);
      if (4'(v) != TYPE_WEAK) begin
        header.kind = 4'(v);
        send(make_frame(header), no_gaps, SB_NIBBLES);
      end
    end
    send_good(seq);
    end_case("sync and type", 1, 30, 0);
    seq++;

    // the zero field is ignored
    begin_case();
    for (int v = 1; v < 8; v++) begin
      header = weak_header(seq);
      header.zero = 3'(v);
      send(make_frame(header), no_gaps, SB_NIBBLES);
      seq++;
    end
    end_case("reserved bits", 7, 0, 0);

    // up to four cycles without a strobe at every place inside a frame
    begin_case();
    for (int k = 1; k < SB_NIBBLES; k++) begin
      for (int length = 1; length <= GAPS_ALLOWED; length++) begin
        gap_before(k, length, seq);
        seq++;
      end
    end
    begin
      int unsigned gaps[SB_NIBBLES];
      for (int k = 0; k < SB_NIBBLES; k++) gaps[k] = (k == 0) ? 0 : GAPS_ALLOWED;
      send(make_frame(weak_header(seq)), gaps, SB_NIBBLES);
      seq++;
    end
    end_case("strobe gaps", 4 * (SB_NIBBLES - 1) + 1, 0, 0);

    // the fifth cycle without a strobe discards, at every place, and the next strobe starts a
    // new frame
    begin_case();
    for (int count = 1; count < SB_NIBBLES; count++) begin
      discard_after(count, seq);
      if (count % 2 == 0) idle($urandom_range(20));
      send_good(seq);
      seq++;
    end
    end_case("discards", SB_NIBBLES - 1, SB_NIBBLES - 1, 0);

    // the rest of a discarded frame starts a frame of its own, which is discarded too
    begin_case();
    frame = make_frame(weak_header(seq));
    send(frame, no_gaps, 6);
    idle(GAPS_ALLOWED + 1);
    for (int k = 6; k < SB_NIBBLES; k++) drive(1'b1, frame[FRAME_BITS-1-4*k-:4]);
    idle(GAPS_ALLOWED + 3);
    send_good(seq);
    seq++;
    end_case("split frame", 1, 2, 0);

    // resync: the next good frame sets the expected number without a gap
    begin_case();
    drive(1'b0, 4'h0, 1'b1);
    seq = seq + 8'd77;
    send_good(seq);
    send_good(seq + 1);
    send_good(seq + 3);
    end_case("resync between frames", 3, 0, 1);
    seq = seq + 8'd4;

    // resync inside a frame, then the frame ends with any number
    begin_case();
    frame = make_frame(weak_header(seq + 8'd40));
    send(frame, no_gaps, 5);
    drive(1'b0, 4'h0, 1'b1);
    for (int k = 5; k < SB_NIBBLES; k++) drive(1'b1, frame[FRAME_BITS-1-4*k-:4]);
    seq = seq + 8'd41;
    send_good(seq);
    end_case("resync inside a frame", 2, 0, 0);
    seq++;

    // a bad frame after resync does not set the expected number
    begin_case();
    drive(1'b0, 4'h0, 1'b1);
    frame = make_frame(weak_header(seq + 8'd9));
    frame[20] = ~frame[20];
    send(frame, no_gaps, SB_NIBBLES);
    discard_after(3, seq);
    seq = seq + 8'd100;
    send_good(seq);
    send_good(seq + 1);
    end_case("resync then bad frames", 2, 2, 0);
    seq++;

    // reset inside a frame forgets the frame and the expected number
    begin_case();
    send(make_frame(weak_header(seq)), no_gaps, 7);
    apply_reset();
    if (idle_o !== 1'b1) fail("receiver not idle after a reset inside a frame");
    seq = seq + 8'd33;
    send_good(seq);
    send_good(seq + 1);
    end_case("reset inside a frame", 2, 0, 0);
    seq = seq + 8'd2;

    // frames back to back at the full link rate
    begin_case();
    for (int i = 0; i < 8; i++) begin
      send_good(seq);
      seq++;
    end
    end_case("back to back", 8, 0, 0);

    // random frames, errors, gaps and resyncs against the model alone
    frames_seen = 0;
    crc_seen = 0;
    gaps_seen = 0;
    for (int cycles = 0; cycles < RANDOM_CYCLES;) begin
      int unsigned gaps  [SB_NIBBLES];
      int unsigned count;
      header = weak_header($urandom_range(99) < 85 ? seq : 8'($urandom()));
      if ($urandom_range(99) < 5) header.sync = 4'($urandom());
      if ($urandom_range(99) < 5) header.kind = 4'($urandom());
      if ($urandom_range(99) < 10) header.zero = 3'($urandom());
      frame = make_frame(header);
      if ($urandom_range(99) < 8) frame[$urandom_range(FRAME_BITS-1)] ^= 1'b1;
      foreach (gaps[k]) gaps[k] = ($urandom_range(99) < 4) ? $urandom_range(GAPS_ALLOWED + 1) : 0;
      count = ($urandom_range(99) < 5) ? $urandom_range(SB_NIBBLES - 1, 1) : SB_NIBBLES;
      send(frame, gaps, count);
      cycles += SB_NIBBLES;

      // a cut frame is mostly followed by a discard, otherwise the next frame completes it
      if (count < SB_NIBBLES && $urandom_range(99) < 80) idle(GAPS_ALLOWED + 1);
      if (header.seq == seq) seq++;
      else seq = header.seq + 8'd1;
      if ($urandom_range(99) < 5) begin
        drive(1'b0, 4'h0, 1'b1);
        cycles++;
      end
      if ($urandom_range(99) < 30) begin
        idle($urandom_range(8));
        cycles += 8;
      end
    end
    idle(GAPS_ALLOWED + 3);
    $display("random: %0d frames, %0d CRC errors, %0d sequence gaps", frames_seen, crc_seen,
             gaps_seen);
    if (frames_seen == 0 || crc_seen == 0 || gaps_seen == 0) fail("random run missed an outcome");
    frames_total += frames_seen;
    crc_total += crc_seen;
    gaps_total += gaps_seen;

    $display("FIGURE cycles compared %0d frames %0d crc_errors %0d seq_gaps %0d discards %0d",
             compared, frames_total, crc_total, gaps_total, discards_total);
    if (errors == 0 && discards_total > 0) begin
      $display("TEST sb_rx PASSED");
    end else begin
      $error("TEST sb_rx FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
