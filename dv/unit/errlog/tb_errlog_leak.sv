`include "bhm_assert.svh"

module tb_errlog_leak;
  timeunit 1ns; timeprecision 1ps;

  import bhm_pkg::*;

  localparam int unsigned LEAK = 200;
  localparam int unsigned HALF_WINDOW = 12;
  localparam int unsigned ROUNDS = 8;

  logic                     clk_i = 1'b0;
  logic                     rst_ni = 1'b0;
  cfg_errlog_t              cfg_i;
  logic                     clear_i = 1'b0;
  logic        [NUM_PC-1:0] event_valid_i = '0;
  ecc_event_t  [NUM_PC-1:0] event_i = '0;
  err_status_t              status_o;
  logic                     ce_event_o;
  logic                     ue_event_o;
  logic                     bucket_event_o;

  always #1.25 clk_i = ~clk_i;

  bhm_errlog dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .clear_i       (clear_i),
      .event_valid_i (event_valid_i),
      .event_i       (event_i),
      .status_o      (status_o),
      .ce_event_o    (ce_event_o),
      .ue_event_o    (ue_event_o),
      .bucket_event_o(bucket_event_o)
  );

  int errors = 0;
  longint cycle = 0;
  longint start = 0;
  int pulses = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni && bucket_event_o) pulses <= pulses + 1;
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // nominal cycle of leak k, counted from the release of reset
  function automatic longint leak_at(int unsigned k);
    return start + longint'(k) * longint'(LEAK);
  endfunction

  task automatic wait_until(longint when);
    while (cycle < when) @(negedge clk_i);
  endtask

  // one correctable event on a lane, then a cycle without one on that lane
  task automatic send(int unsigned pc, weak_row_t row);
    event_valid_i = '0;
    event_i[pc] = '0;
    event_i[pc].ce = 1'b1;
    event_i[pc].ce_word = 3'($urandom());
    event_i[pc].ce_synd = CHECK_W'($urandom());
    event_i[pc].bank = row.bank;
    event_i[pc].row = row.row;
    event_i[pc].slot = SLOT_W'($urandom_range(DATA_SLOTS - 1));
    event_valid_i[pc] = 1'b1;
    @(negedge clk_i);
    event_valid_i = '0;
  endtask

  // events on one row until the threshold must be reached by the last of them
  task automatic top_up(int unsigned pc, weak_row_t row, int unsigned count, string name);
    int pulses_start;
    pulses_start = pulses;
    for (int i = 0; i < int'(count); i++) begin
      send(pc, row);
      repeat (5) @(negedge clk_i);
      if (i < int'(count) - 1 && pulses != pulses_start) begin
        fail($sformatf("%s: threshold reached after %0d of %0d further events", name, i + 1, count
             ));
        return;
      end
    end
    if (pulses != pulses_start + 1) begin
      fail($sformatf(
           "%s: %0d threshold pulses after %0d further events, expected one",
           name,
           pulses - pulses_start,
           count
           ));
    end
    if (!status_o.bucket_row.valid || status_o.bucket_row.pc != 1'(pc) ||
        status_o.bucket_row.bank != row.bank || status_o.bucket_row.row != row.row) begin
      fail($sformatf(
           "%s: ERR_BUCKET_ROW holds pc%0d bank %0d row %0d, expected pc%0d bank %0d row %0d",
           name,
           status_o.bucket_row.pc,
           status_o.bucket_row.bank,
           status_o.bucket_row.row,
           pc,
           row.bank,
           row.row
           ));
    end
  endtask

  initial begin
    int unsigned total;
    cfg_i = '{threshold: 8'd255, leak: 32'(LEAK)};
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    start  = cycle;

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      weak_row_t rows[NUM_PC];
      int unsigned counts[NUM_PC];
      int unsigned threshold;
      int unsigned shift;
      int pulses_start;
      int unsigned k;
      k = 2 * round + 1;
      foreach (rows[pc]) begin
        rows[pc].bank = MAX_BANK_W'($urandom());
        rows[pc].row  = MAX_ROW_W'($urandom());
      end

      // events each row will get in the window, and a threshold above every count the window
      // can reach
      shift  = $urandom_range(3);
      counts = '{default: 1};
      for (
          longint c = leak_at(k + 1) - HALF_WINDOW + shift;
          c < leak_at(k + 1) + HALF_WINDOW + shift;
          c++
      ) begin
        counts[c%2]++;
      end
      threshold = ((counts[0] > counts[1]) ? counts[0] : counts[1]) + 1 + $urandom_range(3);
      cfg_i.threshold = 8'(threshold);

      // a clean table, then one event per row well before the leak
      wait_until(leak_at(k) + 40);
      clear_i = 1'b1;
      @(negedge clk_i);
      clear_i = 1'b0;
      repeat (4) @(negedge clk_i);
      send(0, rows[0]);
      send(1, rows[1]);

      // The window straddles leak k+1 and both lanes alternate, so the log takes an event in
      // every cycle and one of them meets the leak. Whatever their order in that cycle, each
      // count ends the window at its events less one.
      pulses_start = pulses;
      wait_until(leak_at(k + 1) - HALF_WINDOW + shift);
      while (cycle < leak_at(
          k + 1
      ) + HALF_WINDOW + shift) begin
        int unsigned pc;
        pc = int'(cycle % 2);
        event_valid_i = '0;
        event_i[pc] = '0;
        event_i[pc].ce = 1'b1;
        event_i[pc].bank = rows[pc].bank;
        event_i[pc].row = rows[pc].row;
        event_valid_i[pc] = 1'b1;
        @(negedge clk_i);
      end
      event_valid_i = '0;
      repeat (6) @(negedge clk_i);
      if (pulses != pulses_start)
        fail($sformatf("round %0d: threshold pulse inside the window", round));

      // each count is now its events less the one leak
      top_up(0, rows[0], threshold - (counts[0] - 1), $sformatf("round %0d pc0", round));
      top_up(1, rows[1], threshold - (counts[1] - 1), $sformatf("round %0d pc1", round));
      total = 2 * threshold + 2;
      if (status_o.ce_count != 16'(total)) begin
        fail($sformatf(
             "round %0d: ERR_COUNT shows %0d correctable events, expected %0d",
             round,
             status_o.ce_count,
             total
             ));
      end
      if (cycle >= leak_at(k + 2) - 2) fail($sformatf("round %0d ran into the next leak", round));
      $display("round %0d: %0d and %0d events, threshold %0d", round, counts[0], counts[1],
               threshold);
    end

    if (errors == 0) begin
      $display("TEST errlog_leak PASSED");
    end else begin
      $error("TEST errlog_leak FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
