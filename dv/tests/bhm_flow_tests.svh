// write addresses running ahead of their data, with no channel held

localparam int unsigned FLOW_OPEN = 16;
localparam int unsigned FLOW_LEAD_MAX = 12;
localparam int unsigned FLOW_ROUND_LINES = 24;
localparam int unsigned FLOW_HOLD_READS = 8;
localparam int unsigned FLOW_LEAD_STEP = 12;
localparam int unsigned FLOW_STREAM_QUEUE = 24;
localparam int unsigned FLOW_PATIENCE = 200;
localparam longint FLOW_W_HOLD = 400;
localparam longint FLOW_DRAIN = 2000;
localparam logic [7:0] FLOW_ID_BASE = 8'h6c;

bit flow_on = 1'b0;
bit flow_check_aw = 1'b0;
bit flow_check_w = 1'b0;
longint flow_aw_stalls;
longint flow_w_stalls;
longint flow_round_aw_stalls;
longint flow_round_w_stalls;
longint flow_aw_beats_q = 0;
longint flow_w_offered;
longint flow_w_taken;
longint flow_waiting_max;
longint flow_open_max;

function automatic logic [AXI_ID_W-1:0] flow_id(int unsigned n);
  return {FLOW_ID_BASE, 8'(n)};
endfunction

// Open bursts and waiting beats are the master's counts before this edge. A burst answered in
// the cycle of an AW handshake frees its place for it.
always @(posedge clk) begin
  longint open;
  longint waiting;
  if (rst_n && flow_on) begin
    open = u_axi.aw_sent - u_axi.b_seen;
    waiting = u_axi.aw_beats - u_axi.w_sent;
    if (awvalid && awready && open - longint'(bvalid && bready) >= longint'(FLOW_OPEN)) begin
      test_fail($sformatf(
                "aw_ahead: AW took id %h at cycle %0d with %0d bursts open", awid, cycle, open));
    end

    // AW stops only at the open-burst limit while W is free
    if (flow_check_aw && awvalid && !awready && open < longint'(FLOW_OPEN)) begin
      flow_aw_stalls++;
      flow_round_aw_stalls++;
      if (flow_round_aw_stalls == 1) begin
        test_fail($sformatf(
                  "aw_ahead: AW refused id %h at cycle %0d with %0d bursts open and %0d beats waiting for data",
                  awid,
                  cycle,
                  open,
                  waiting
                  ));
      end
    end

    // The host port takes one W beat per cycle while the queues take lines. That is a rate, and
    // no delay from AW to W is given, so only beats whose AW was taken two edges back or more
    // are counted.
    if (flow_check_w && wvalid && flow_aw_beats_q > u_axi.w_sent) begin
      flow_w_offered++;
      if (wready) begin
        flow_w_taken++;
      end else begin
        flow_w_stalls++;
        flow_round_w_stalls++;
        if (flow_round_w_stalls == 1) begin
          test_fail($sformatf(
                    "aw_ahead: W beat %0d refused at cycle %0d with its AW taken, %0d bursts open and %0d beats waiting for data",
                    u_axi.w_sent,
                    cycle,
                    open,
                    waiting
                    ));
        end
      end
    end

    if (flow_check_aw && waiting > flow_waiting_max) flow_waiting_max = waiting;
    if (open > flow_open_max) flow_open_max = open;
  end
  flow_aw_beats_q = u_axi.aw_beats;
end

// Full-line INCR burst of one to four lines from a random line, or of 8 to 64 lines, some of
// them in 32-byte beats. A burst may cross between the pseudo channels at every line.
function automatic axi_cmd_t flow_write(bit long_burst, logic [AXI_ID_W-1:0] id);
  axi_cmd_t cmd;
  int unsigned lines;
  int unsigned size;
  lines = long_burst ? $urandom_range(64, 8) : $urandom_range(4, 1);
  size  = (long_burst && $urandom_range(1) == 0) ? 5 : 6;
  cmd   = make_cmd(id, random_line(), lines * (LINE_BYTES >> size) - 1, size, AXI_BURST_INCR);
  u_axi.write_random(cmd, 1'b0);
  return cmd;
endfunction

function automatic void flow_read_back(axi_cmd_t cmds[$]);
  axi_cmd_t cmd;
  foreach (cmds[i]) begin
    cmd = cmds[i];
    cmd.id = flow_id(16 + i % 4);
    u_axi.push_ar(cmd);
  end
endfunction

// Every write of the test reaches the device, so the next round finds the queues and the write
// buffer empty. Scrub writes are counted with the host lines, which can end the wait early.
task automatic flow_wait_drained();
  longint start;
  wait_idle();
  start = cycle;
  while (u_sb.lines_written - (wr_count[0] + wr_count[1] - check_wr_count[0] - check_wr_count[1]) / 2 > 0
         && cycle - start < FLOW_DRAIN)
    @(posedge clk);
  wait_cycles(50);
  @(negedge clk);
endtask

// W held while more than 16 bursts are offered on AW, with reads issued behind them
task automatic flow_hold_round(string label, bit long_bursts);
  axi_cmd_t cmds[$];
  longint aw_base;
  longint w_base;
  longint b_base;
  longint ar_base;
  longint hold;
  longint taken;
  longint beats;
  int unsigned count;
  flow_wait_drained();
  aw_base = u_axi.aw_sent;
  w_base = u_axi.w_sent;
  b_base = u_axi.b_seen;
  ar_base = u_axi.ar_sent;
  count = FLOW_OPEN + 2 + $urandom_range(4);
  u_axi.hold_w = 1'b1;
  for (int n = 0; n < int'(count); n++)
    cmds.push_back(flow_write(long_bursts, flow_id($urandom_range(5))));

  // a read is never held behind a write that waits for its data, so these return in the hold
  for (int n = 0; n < int'(FLOW_HOLD_READS); n++) begin
    read_line(flow_id(8 + n % 2), n < 2 ? cmds[$urandom_range(count-1)].addr : random_line());
  end
  flow_check_aw = 1'b1;
  flow_waiting_max = 0;
  flow_round_aw_stalls = 0;
  hold = FLOW_W_HOLD + longint'($urandom_range(200));
  repeat (hold) @(negedge clk);
  flow_check_aw = 1'b0;

  taken = u_axi.aw_sent - aw_base;
  beats = 0;
  for (int n = 0; n < taken && n < int'(count); n++) beats += longint'(cmds[n].len) + 1;
  $display(
      "aw_ahead: %s, W held %0d cycles, AW took %0d of %0d bursts with %0d beats waiting for data, %0d of %0d reads open",
      label, hold, taken, count, beats, u_axi.reads_open(), FLOW_HOLD_READS);
  if (taken != FLOW_OPEN || !(awvalid && !awready)) begin
    test_fail($sformatf(
              "aw_ahead: %s, AW took %0d bursts before any W beat (AW valid %0b ready %0b), the open-burst limit is %0d",
              label,
              taken,
              awvalid,
              awready,
              FLOW_OPEN
              ));
  end
  if (u_axi.w_sent != w_base || u_axi.b_seen != b_base) begin
    test_fail($sformatf(
              "aw_ahead: %s, %0d W beats and %0d B in the hold",
              label,
              u_axi.w_sent - w_base,
              u_axi.b_seen - b_base
              ));
  end
  if (u_axi.ar_sent - ar_base != FLOW_HOLD_READS || u_axi.reads_open() != 0) begin
    test_fail($sformatf(
              "aw_ahead: %s, %0d of %0d reads taken and %0d still open behind the bursts waiting for data",
              label,
              u_axi.ar_sent - ar_base,
              FLOW_HOLD_READS,
              u_axi.reads_open()
              ));
  end

  u_axi.hold_w = 1'b0;
  wait_idle();
  if (u_axi.aw_sent - aw_base != count || u_axi.b_seen - b_base != count) begin
    test_fail($sformatf(
              "aw_ahead: %s, %0d bursts taken and %0d answered of %0d",
              label,
              u_axi.aw_sent - aw_base,
              u_axi.b_seen - b_base,
              count
              ));
  end
  @(negedge clk);
  flow_read_back(cmds);
  wait_idle();
endtask

// W follows AW at a fixed lead from an idle host port, so every line must pass at one per cycle
task automatic flow_lead_round(int unsigned lead);
  axi_cmd_t cmds  [$];
  longint   lines;
  flow_wait_drained();
  $display("aw_ahead: lead %0d from cycle %0d", lead, cycle);
  u_axi.w_lead = int'(lead);
  u_axi.w_lead_patience = 0;
  lines = 0;
  while (lines < FLOW_ROUND_LINES) begin
    cmds.push_back(flow_write(1'b0, flow_id($urandom_range(5))));
    lines += longint'(cmds[$].len) + 1;
  end
  flow_check_aw = 1'b1;
  flow_check_w = 1'b1;
  flow_waiting_max = 0;
  flow_round_aw_stalls = 0;
  flow_round_w_stalls = 0;
  wait_idle();
  @(negedge clk);
  flow_check_aw = 1'b0;
  flow_check_w  = 1'b0;
  u_axi.w_lead  = -1;
  $display(
      "aw_ahead: lead %0d, %0d bursts of %0d lines, at most %0d beats waiting for data, %0d AW and %0d W stalls",
      lead, cmds.size(), lines, flow_waiting_max, flow_round_aw_stalls, flow_round_w_stalls);

  // guards the stimulus: AW must have run the whole lead ahead
  if (flow_waiting_max < longint'(lead)) begin
    test_fail($sformatf(
              "aw_ahead: lead %0d, AW ran at most %0d beats ahead of W", lead, flow_waiting_max));
  end
  flow_read_back(cmds);
  wait_idle();
endtask

// a long stream with reads, the lead moving every few bursts, and no drain between
task automatic flow_stream(int unsigned bursts);
  axi_cmd_t cmds[$];
  axi_cmd_t cmd;
  longint aw_base;
  longint b_base;
  flow_wait_drained();
  aw_base = u_axi.aw_sent;
  b_base = u_axi.b_seen;
  flow_open_max = 0;
  u_axi.w_lead_patience = FLOW_PATIENCE;
  for (int n = 0; n < int'(bursts); n++) begin
    if (n % FLOW_LEAD_STEP == 0) u_axi.w_lead = $urandom_range(FLOW_LEAD_MAX);
    if ($urandom_range(3) == 0) begin
      if (cmds.size() != 0 && $urandom_range(1) == 0) cmd = cmds[$urandom_range(cmds.size()-1)];
      else cmd = make_cmd(0, random_line(), $urandom_range(3), 6, AXI_BURST_INCR);
      cmd.id = flow_id(8 + $urandom_range(3));
      u_axi.push_ar(cmd);
    end else begin
      cmds.push_back(flow_write(1'b0, flow_id($urandom_range(5))));
    end
    while (u_axi.pending() > FLOW_STREAM_QUEUE) @(negedge clk);
  end
  wait_idle();
  @(negedge clk);
  u_axi.w_lead = -1;
  u_axi.w_lead_patience = 0;
  $display("aw_ahead: stream of %0d writes, %0d answered, at most %0d bursts open", cmds.size(),
           u_axi.b_seen - b_base, flow_open_max);
  if (u_axi.aw_sent - aw_base != cmds.size() || u_axi.b_seen - b_base != cmds.size()) begin
    test_fail($sformatf(
              "aw_ahead: stream, %0d bursts taken and %0d answered of %0d",
              u_axi.aw_sent - aw_base,
              u_axi.b_seen - b_base,
              cmds.size()
              ));
  end
  flow_read_back(cmds);
  wait_idle();
endtask

// +PART=hold, lead or stream runs one part alone, and +LEAD_MAX narrows the leads
task automatic test_aw_ahead();
  string part;
  int unsigned rounds;
  int unsigned bursts;
  int unsigned lead_max;
  int unsigned leads[$];
  real rate;
  if (!$value$plusargs("PART=%s", part)) part = "all";
  if (!(part inside {"all", "hold", "lead", "stream"})) test_fail({"aw_ahead: no part ", part});
  if (!$value$plusargs("LEAD_MAX=%d", lead_max)) lead_max = FLOW_LEAD_MAX;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2 * (lead_max + 1);
  if (!$value$plusargs("BURSTS=%d", bursts)) bursts = 300;
  wait_init();
  u_axi.set_gaps(0, 0, 0, 0, 0);
  flow_aw_stalls = 0;
  flow_w_stalls = 0;
  flow_w_offered = 0;
  flow_w_taken = 0;
  flow_open_max = 0;
  flow_on = 1'b1;

  // 16 bursts taken with no W, then the same with long and narrow bursts
  if (part inside {"all", "hold"}) begin
    for (int n = 0; n < 3; n++) flow_hold_round($sformatf("hold round %0d", n), 1'b0);
    flow_hold_round("long bursts", 1'b1);
  end

  // every lead from 0 to 12 lines, in an order drawn from the seed
  if (part inside {"all", "lead"}) begin
    for (int n = 0; n < int'(rounds); n++) leads.push_back(n % (lead_max + 1));
    for (int n = leads.size() - 1; n > 0; n--) begin
      int unsigned pick;
      int unsigned lead;
      pick = $urandom_range(n);
      lead = leads[n];
      leads[n] = leads[pick];
      leads[pick] = lead;
    end
    foreach (leads[n]) flow_lead_round(leads[n]);
    rate = flow_w_offered == 0 ? 0.0 : real'(flow_w_taken) / real'(flow_w_offered);
    $display(
        "aw_ahead: %0d W beats offered with their AW taken, %0d taken, %0.3f per cycle, %0d AW stalls",
        flow_w_offered, flow_w_taken, rate, flow_aw_stalls);
    figure("aw_ahead_w_rate", rate, "lines_per_cycle", "1.0");
    if (flow_w_offered == 0) test_fail("aw_ahead: no W beat was measured");
  end

  if (part inside {"all", "stream"}) flow_stream(bursts);
  flow_on = 1'b0;
endtask

task automatic run_flow_test(string name, output bit found);
  found = 1'b1;
  case (name)
    // verilog_format: off
    "aw_ahead": fork begin test_random_start(); test_aw_ahead(); end join
    // verilog_format: on
    default: found = 1'b0;
  endcase
endtask
