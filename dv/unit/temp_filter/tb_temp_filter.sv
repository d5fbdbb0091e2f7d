`include "bhm_assert.svh"

module tb_temp_filter;
  timeunit 1ns; timeprecision 1ps;

  // two synchronizer stages and the output register may follow the stable count
  localparam int unsigned LATENCY_SLACK = 5;

  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  logic [ 1:0] temp_rate_i = 2'd0;
  logic [15:0] stable_i = 16'd400;
  logic [ 1:0] temp_shift_o;

  always #1.25 clk_i = ~clk_i;

  bhm_temp_filter dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .temp_rate_i (temp_rate_i),
      .stable_i    (stable_i),
      .temp_shift_o(temp_shift_o)
  );

  int errors = 0;
  int changes = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // The synchronizer has two stages, so the filter must see the code of two edges before.
  // The output latency is only bounded, so this is the check on the stage count.
  logic [1:0][1:0] rate_seen;
  int unsigned sync_checks = 0;

  always @(posedge clk_i) rate_seen <= {rate_seen[0], temp_rate_i};

  always @(negedge clk_i) begin
    if (rst_ni && $time > 10) begin
      sync_checks++;
      if (dut.rate_sync !== rate_seen[1])
        fail($sformatf(
             "synchronizer output %0d, code two edges before %0d", dut.rate_sync, rate_seen[1]));
    end
  end

  // codes 0, 1, 2 and 3 are 1X, 2X, 4X and 4X
  function automatic logic [1:0] shift_of(logic [1:0] code);
    return (code == 2'd0) ? 2'd0 : (code == 2'd1) ? 2'd1 : 2'd2;
  endfunction

  // a new code held from now must not show before stable cycles and must show soon after
  task automatic change(logic [1:0] code, int unsigned stable);
    logic [1:0] old_shift;
    int unsigned waited;
    old_shift = temp_shift_o;
    stable_i = 16'(stable);
    temp_rate_i = code;
    waited = 0;
    while (temp_shift_o == old_shift && waited < stable + LATENCY_SLACK) begin
      @(negedge clk_i);
      waited++;
    end
    if (shift_of(code) != old_shift) begin
      if (temp_shift_o != shift_of(code)) begin
        fail($sformatf(
             "code %0d with TEMP_STABLE %0d not in effect after %0d cycles", code, stable, waited));
      end else if (waited < stable) begin
        fail($sformatf(
             "code %0d with TEMP_STABLE %0d in effect after %0d cycles", code, stable, waited));
      end
      changes++;
    end else if (temp_shift_o != old_shift) begin
      fail($sformatf("shift moved to %0d for code %0d of the same rate", temp_shift_o, code));
    end
  endtask

  // a code held for fewer than stable cycles never takes effect
  task automatic glitch(logic [1:0] code, int unsigned length, int unsigned stable);
    logic [1:0] old_code;
    logic [1:0] old_shift;
    old_code = temp_rate_i;
    old_shift = temp_shift_o;
    stable_i = 16'(stable);
    temp_rate_i = code;
    repeat (length) @(negedge clk_i);
    temp_rate_i = old_code;
    repeat (stable + LATENCY_SLACK + 4) begin
      @(negedge clk_i);
      if (temp_shift_o != old_shift) begin
        fail($sformatf(
             "code %0d held %0d cycles took effect with TEMP_STABLE %0d", code, length, stable));
        break;
      end
    end
  endtask

  initial begin
    logic [1:0] code;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    if (temp_shift_o != 2'd0) fail("shift not 1X after reset");

    // every change between codes at small and reset-value stable counts
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        change(2'(from), 16);
        repeat (30) @(negedge clk_i);
        change(2'(to), $urandom_range(40));
        repeat (10) @(negedge clk_i);
      end
    end
    change(2'd1, 400);
    change(2'd2, 400);

    // short codes are filtered out
    for (int i = 0; i < 20; i++) begin
      int unsigned stable;
      stable = $urandom_range(60, 10);
      code   = 2'($urandom());
      glitch(code, $urandom_range(stable - 4, 1), stable);
    end

    // the largest count, past which the stable run stops counting
    change(2'd0, 16);
    change(2'd3, 16'hffff);
    repeat (3000) @(negedge clk_i);

    // a code that has been stable for longer than a smaller count takes effect at once
    stable_i = 16'hffff;
    temp_rate_i = 2'd1;
    repeat (3000) @(negedge clk_i);
    if (temp_shift_o != 2'd2) fail("code 1 in effect before its stable count");
    stable_i = 16'd1000;
    repeat (LATENCY_SLACK) @(negedge clk_i);
    if (temp_shift_o != 2'd1) fail("code 1, stable for 3,000 cycles, not in effect at 1,000");

    $display("FIGURE changes %0d", changes);
    if (sync_checks < 1000) fail($sformatf("synchronizer checked in %0d cycles", sync_checks));
    if (errors == 0 && changes > 10) begin
      $display("TEST temp_filter PASSED");
    end else begin
      $error("TEST temp_filter FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
