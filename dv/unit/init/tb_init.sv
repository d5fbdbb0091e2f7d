`include "bhm_assert.svh"

module tb_init;
  import bhm_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // cycles the sequencer may add around each event, on top of the programmed waits
  localparam int EVENT_SLACK = 3;
  localparam int WATCHDOG = 40000;

  typedef struct packed {
    logic     is_wait;
    row_cmd_t cmd;
    int       wait_cycles;
  } event_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1.25 clk_i = ~clk_i;

  logic                     phy_init_done_i;
  cfg_init_t                cfg_init_i;
  cfg_timing_t              cfg_timing_i;
  logic        [NUM_PC-1:0] dev_busy_i;
  logic        [      15:0] busy_limit_i;
  logic        [NUM_PC-1:0] cmd_valid_o;
  row_cmd_t    [NUM_PC-1:0] cmd_o;
  logic        [NUM_PC-1:0] cmd_ready_i;
  logic                     par_clear_o;
  logic                     init_done_o;
  logic        [NUM_PC-1:0] pc_done_o;

  bhm_init dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phy_init_done_i(phy_init_done_i),
      .cfg_init_i     (cfg_init_i),
      .cfg_timing_i   (cfg_timing_i),
      .dev_busy_i     (dev_busy_i),
      .busy_limit_i   (busy_limit_i),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_o          (cmd_o),
      .cmd_ready_i    (cmd_ready_i),
      .par_clear_o    (par_clear_o),
      .init_done_o    (init_done_o),
      .pc_done_o      (pc_done_o)
  );

  int                    cyc = 0;
  int                    errors = 0;
  int                    sequences = 0;
  int                    commands_seen = 0;
  int                    waits_seen = 0;
  int                    ready_stalls = 0;
  int                    split_takes = 0;
  int                    busy_holds = 0;
  int                    busy_limits = 0;
  int                    step_waits = 0;

  // expected sequence
  event_t                events            [     $];
  int                    ev_idx;
  int                    last_done_cycle;
  int                    pending_wait;
  int                    pending_events;
  bit                    cmd_started;
  bit       [NUM_PC-1:0] taken;
  bit                    clear_seen;
  bit                    done_seen;
  int                    done_rise_cycle;
  int                    phy_done_cycle;
  bit       [NUM_PC-1:0] valid_prev;
  bit       [NUM_PC-1:0] ready_prev;
  row_cmd_t [NUM_PC-1:0] cmd_prev;

  // readiness in percent per pseudo channel
  int                    p_ready           [NUM_PC];

  // A refresh from before the reset: dev_busy_i of each pseudo channel is high from the reset
  // for busy_len cycles, and random once the first command has been offered, because the
  // sequencer reads it only before its first command.
  int                    busy_len          [NUM_PC];
  int                    release_cycle;
  int                    busy_fall_cycle;
  bit                    first_seen;

  always @(posedge clk_i) cyc <= cyc + 1;

  `BHM_ASSERT(ReadyKnown, !$isunknown(cmd_ready_i))

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endfunction

  function automatic row_cmd_t plain_cmd(row_op_e op);
    row_cmd_t cmd;
    cmd    = '0;
    cmd.op = op;
    return cmd;
  endfunction

  // reference model of the sequence
  function automatic void build_events();
    int unsigned count;
    event_t      ev;
    events.delete();
    ev.is_wait     = 1'b0;
    ev.wait_cycles = 0;
    ev.cmd         = plain_cmd(ROW_PDX);
    events.push_back(ev);
    ev.cmd = plain_cmd(ROW_SRX);
    events.push_back(ev);
    ev.is_wait = 1'b1;
    ev.cmd = '0;
    ev.wait_cycles = (cfg_timing_i.txp > cfg_timing_i.txs) ? int'(cfg_timing_i.txp) :
                                                            int'(cfg_timing_i.txs);
    events.push_back(ev);
    count = (cfg_init_i.step_count > INIT_STEPS) ? INIT_STEPS : cfg_init_i.step_count;
    for (int unsigned i = 0; i < count; i++) begin
      init_step_t s;
      s              = cfg_init_i.steps[i];
      ev             = '0;
      ev.is_wait     = (s.op == INIT_WAIT);
      ev.wait_cycles = int'(s.wait_cycles);
      case (s.op)
        INIT_MRS: begin
          ev.cmd.op   = ROW_MRS;
          ev.cmd.bank = {1'b0, s.mr};
          ev.cmd.row  = {8'h00, s.value};
        end
        INIT_PREA: ev.cmd.op = ROW_PREA;
        INIT_REF:  ev.cmd.op = ROW_REF;
        default:   ev.cmd = '0;
      endcase
      events.push_back(ev);
    end
  endfunction

  function automatic void start_model();
    ev_idx          = 0;
    last_done_cycle = 0;
    pending_wait    = 0;
    pending_events  = 0;
    cmd_started     = 1'b0;
    taken           = '0;
    clear_seen      = 1'b0;
    done_seen       = 1'b0;
    phy_done_cycle  = -1;
    valid_prev      = '0;
    ready_prev      = '0;
    first_seen      = 1'b0;
  endfunction

  // skip over wait events, adding up the time they call for
  function automatic void absorb_waits();
    while (ev_idx < events.size() && events[ev_idx].is_wait) begin
      pending_wait += events[ev_idx].wait_cycles;
      pending_events++;
      waits_seen++;
      ev_idx++;
    end
  endfunction

  function automatic void check_gap(string what);
    int gap;
    gap = cyc - last_done_cycle - 1;
    if (gap < pending_wait) begin
      fail($sformatf("%s after %0d idle cycles, %0d required", what, gap, pending_wait));
    end
    if (gap > pending_wait + EVENT_SLACK * (pending_events + 1)) begin
      fail($sformatf(
           "%s after %0d idle cycles, at most %0d expected",
           what,
           gap,
           pending_wait + EVENT_SLACK * (pending_events + 1)
           ));
    end
  endfunction

  function automatic int rfc_wait();
    return (cfg_timing_i.trfc > cfg_timing_i.trfcpb) ? int'(cfg_timing_i.trfc) :
                                                       int'(cfg_timing_i.trfcpb);
  endfunction

  // The first command waits until max(tRFC, tRFCpb) has passed since the reset, then until
  // busy is low on both channels or has stayed high for the busy limit after that point.
  function automatic void check_first_cmd();
    int rfc;
    int after_rfc;
    int expected;
    int limit_cycle;
    rfc       = rfc_wait();
    after_rfc = cyc - release_cycle - 1 - rfc;
    if (after_rfc < 0) begin
      fail($sformatf(
           "first command %0d cycles after reset, tRFC wait %0d", cyc - release_cycle - 1, rfc));
    end
    if (dev_busy_i != '0) begin
      busy_limits++;
      if (after_rfc < int'(busy_limit_i)) begin
        fail($sformatf(
             "first command while dev_busy_i is high, %0d cycles after tRFC, limit %0d",
             after_rfc,
             busy_limit_i
             ));
      end
    end else if (busy_fall_cycle > release_cycle + rfc) begin
      busy_holds++;
    end
    // latest expected: after the clear, the tRFC wait and the busy fall or its limit
    expected = last_done_cycle + 2;
    if (release_cycle + rfc + 1 > expected) expected = release_cycle + rfc + 1;
    limit_cycle = ((release_cycle + rfc > last_done_cycle + 1) ? release_cycle + rfc :
                                                                 last_done_cycle + 1) +
        int'(busy_limit_i) + 1;
    if (busy_fall_cycle + 2 < limit_cycle) limit_cycle = busy_fall_cycle + 2;
    if (limit_cycle > expected) expected = limit_cycle;
    if (cyc > expected + EVENT_SLACK) begin
      fail($sformatf("first command at %0d, expected by %0d", cyc, expected + EVENT_SLACK));
    end
  endfunction

  // busy of the refresh that runs at the reset, then random
  function automatic void drive_busy();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (first_seen) dev_busy_i[pc] = ($urandom_range(3) == 0);
      else dev_busy_i[pc] = (cyc - release_cycle < busy_len[pc]);
    end
  endfunction

  // one cycle, at the falling edge
  task automatic monitor_and_drive();
    bit [NUM_PC-1:0] take;

    // parity clear comes once, after the PHY is trained
    if (par_clear_o) begin
      if (clear_seen) fail("second parity-clear pulse");
      if (phy_done_cycle < 0 || phy_done_cycle >= cyc) fail("parity clear before PHY init done");
      else if (cyc - phy_done_cycle > EVENT_SLACK) fail("parity clear late");
      clear_seen      = 1'b1;
      last_done_cycle = cyc;
    end
    if (!clear_seen && (cmd_valid_o != '0)) fail("command before parity clear");

    // readiness for this cycle
    for (int pc = 0; pc < NUM_PC; pc++) begin
      cmd_ready_i[pc] = ($urandom_range(99) < p_ready[pc]);
    end
    take = cmd_valid_o & cmd_ready_i;

    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (valid_prev[pc] && !ready_prev[pc]) begin
        if (!cmd_valid_o[pc]) fail($sformatf("pc%0d valid dropped before it was taken", pc));
        else if (cmd_o[pc] != cmd_prev[pc])
          fail($sformatf("pc%0d command changed while waiting", pc));
      end
      if (cmd_valid_o[pc] && !cmd_ready_i[pc]) ready_stalls++;
    end

    if (cmd_valid_o != '0) begin
      if (ev_idx >= events.size()) begin
        fail("command after the sequence ended");
      end else begin
        if (!cmd_started) begin
          if (!first_seen) check_first_cmd();
          else check_gap($sformatf("command %0d", ev_idx));
          cmd_started = 1'b1;
          first_seen  = 1'b1;
        end
        for (int pc = 0; pc < NUM_PC; pc++) begin
          if (!cmd_valid_o[pc]) continue;
          if (taken[pc]) fail($sformatf("pc%0d offered a command it already took", pc));
          if (cmd_o[pc] != events[ev_idx].cmd) begin
            fail($sformatf("pc%0d command %h, expected %h", pc, cmd_o[pc], events[ev_idx].cmd));
          end
        end
      end
    end

    taken |= take;
    if (take != '0 && taken != '1) split_takes++;
    if (taken == '1) begin
      commands_seen++;
      taken           = '0;
      cmd_started     = 1'b0;
      last_done_cycle = cyc;
      // the wait of a command step counts from the cycle after both have taken it
      pending_wait    = events[ev_idx].wait_cycles;
      pending_events  = (pending_wait != 0) ? 1 : 0;
      if (pending_wait != 0) step_waits++;
      ev_idx++;
      absorb_waits();
    end

    if (pc_done_o != {NUM_PC{init_done_o}})
      fail("a channel's done copy differs from the done flag");

    // done rises once every event is through, and stays
    if (init_done_o) begin
      if (!done_seen) begin
        if (ev_idx < events.size()) fail("init done before the sequence ended");
        else check_gap("init done");
        done_seen       = 1'b1;
        done_rise_cycle = cyc;
      end
      if (cmd_valid_o != '0) fail("command offered after init done");
    end else if (done_seen) begin
      fail("init done fell");
    end

    valid_prev = cmd_valid_o;
    ready_prev = cmd_ready_i;
    cmd_prev   = cmd_o;
    drive_busy();
  endtask

  task automatic cycle();
    @(negedge clk_i);
    monitor_and_drive();
  endtask

  task automatic apply_reset(bit keep_phy_done);
    @(negedge clk_i);
    rst_ni          = 1'b0;
    cmd_ready_i     = '0;
    phy_init_done_i = keep_phy_done && phy_init_done_i;
    repeat (2) @(negedge clk_i);
    if (cmd_valid_o != '0 || par_clear_o || init_done_o) fail("outputs active in reset");
    build_events();
    start_model();
    if (phy_init_done_i) phy_done_cycle = cyc;
    release_cycle   = cyc;
    busy_fall_cycle = cyc;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (cyc + busy_len[pc] > busy_fall_cycle) busy_fall_cycle = cyc + busy_len[pc];
    end
    drive_busy();
    rst_ni = 1'b1;
  endtask

  // one whole sequence, with the PHY done after a random delay
  task automatic run_sequence(int phy_delay, bit keep_phy_done);
    int limit;
    apply_reset(keep_phy_done);
    limit = cyc + WATCHDOG;
    for (int i = 0; i < phy_delay; i++) begin
      cycle();
      if (!phy_init_done_i && (par_clear_o || cmd_valid_o != '0)) begin
        fail("activity before PHY init done");
      end
    end
    if (!phy_init_done_i) begin
      phy_init_done_i = 1'b1;
      phy_done_cycle  = cyc;
    end
    while (!done_seen && cyc < limit) cycle();
    if (!done_seen) fail("sequence did not finish");
    repeat (20) cycle();
    sequences++;
  endtask

  function automatic void random_timing();
    cfg_timing_i        = TIMING_DEFAULT;
    cfg_timing_i.txp    = 8'($urandom_range(255));
    cfg_timing_i.txs    = 10'($urandom_range(1023));
    cfg_timing_i.trfc   = 10'($urandom_range(300, 4));
    cfg_timing_i.trfcpb = 10'($urandom_range(150, 4));
    if ($urandom_range(1) == 0) cfg_timing_i.txs = 10'($urandom_range(20));
    if ($urandom_range(3) == 0) cfg_timing_i.trfcpb = 10'($urandom_range(400, 4));
  endfunction

  // a refresh running at the reset on some channels, held by busy, at times past the limit
  function automatic void random_busy();
    busy_limit_i = 16'($urandom_range(300));
    if ($urandom_range(3) == 0) busy_limit_i = 16'($urandom_range(3));
    for (int pc = 0; pc < NUM_PC; pc++) begin
      busy_len[pc] = 0;
      if ($urandom_range(1) == 0) busy_len[pc] = $urandom_range(800);
    end
  endfunction

  function automatic void random_program(int unsigned count);
    cfg_init_i            = '0;
    cfg_init_i.step_count = 5'(count);
    for (int i = 0; i < INIT_STEPS; i++) begin
      cfg_init_i.steps[i].op          = init_op_e'($urandom_range(3));
      cfg_init_i.steps[i].mr          = 4'($urandom());
      cfg_init_i.steps[i].value       = 8'($urandom());
      cfg_init_i.steps[i].wait_cycles = 16'($urandom_range(40));
      if ($urandom_range(9) == 0) cfg_init_i.steps[i].wait_cycles = 16'($urandom_range(600));
    end
  endfunction

  function automatic void random_ready();
    for (int pc = 0; pc < NUM_PC; pc++) p_ready[pc] = $urandom_range(100, 5);
  endfunction

  initial begin
    int mid;

    phy_init_done_i = 1'b0;
    cmd_ready_i     = '0;
    dev_busy_i      = '0;
    busy_limit_i    = REFRESH_DEFAULT.busy_limit;
    cfg_timing_i    = TIMING_DEFAULT;
    cfg_init_i      = init_default();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      p_ready[pc]  = 100;
      busy_len[pc] = 0;
    end

    // reset defaults, always ready
    build_events();
    if (events.size() != 7 || events[3].cmd.op != ROW_PREA || events[4].cmd.op != ROW_REF ||
        events[5].cmd.op != ROW_REF || !events[6].is_wait || events[6].wait_cycles != 16) begin
      fail("reset sequence is not PREA, REF, REF, WAIT 16");
    end
    run_sequence(10, 1'b0);

    // The waits of command steps: PREA wait 200, MRS MR3 = 7 wait 150, PREA, REF wait 300,
    // PREA. The sequencer must keep each wait before the next command.
    cfg_init_i            = '0;
    cfg_init_i.step_count = 5'd5;
    cfg_init_i.steps[0]   = init_step_t'(30'(32'h100000C8));
    cfg_init_i.steps[1]   = init_step_t'(30'(32'h03070096));
    cfg_init_i.steps[2]   = init_step_t'(30'(32'h10000000));
    cfg_init_i.steps[3]   = init_step_t'(30'(32'h2000012C));
    cfg_init_i.steps[4]   = init_step_t'(30'(32'h10000000));
    run_sequence(10, 1'b0);

    // A REF held by busy at the reset, with the PHY done after the tRFC wait: no command while
    // dev_busy_i is high on either channel. Then the PHY trained throughout and busy past the
    // limit, which ends the wait.
    cfg_init_i  = init_default();
    busy_len[0] = 150;
    busy_len[1] = 120;
    run_sequence(100, 1'b0);
    busy_len[1] = 0;
    busy_limit_i = 16'd40;
    phy_init_done_i = 1'b1;
    run_sequence(0, 1'b1);
    busy_len[0]  = 0;
    busy_limit_i = REFRESH_DEFAULT.busy_limit;

    // reset defaults, random readiness, exit times and busy at the reset
    for (int i = 0; i < 4; i++) begin
      random_timing();
      random_ready();
      random_busy();
      run_sequence($urandom_range(200), 1'b0);
    end

    // programmed sequences, full length and empty included
    for (int i = 0; i < 30; i++) begin
      random_timing();
      random_ready();
      random_busy();
      case (i)
        0: random_program(INIT_STEPS);
        1: random_program(0);
        2: random_program(31);
        default: random_program($urandom_range(INIT_STEPS));
      endcase
      run_sequence($urandom_range(100), $urandom_range(1));
    end

    // one channel slow to accept
    random_program(INIT_STEPS);
    p_ready[0] = 100;
    p_ready[1] = 5;
    run_sequence(3, 1'b1);

    // reset in the middle of a sequence, PHY still trained
    for (int i = 0; i < 8; i++) begin
      random_timing();
      random_ready();
      random_busy();
      random_program($urandom_range(INIT_STEPS, 4));
      phy_init_done_i = 1'b1;
      apply_reset(1'b1);
      mid = $urandom_range(300, 2);
      repeat (mid) cycle();
      run_sequence(0, 1'b1);
    end

    $display("FIGURE sequences %0d commands %0d waits %0d ready_stalls %0d split_takes %0d",
             sequences, commands_seen, waits_seen, ready_stalls, split_takes);
    $display("FIGURE step_waits %0d busy_holds %0d busy_limits %0d", step_waits, busy_holds,
             busy_limits);
    if (errors == 0 && sequences == 47 && split_takes > 0 && ready_stalls > 0 && step_waits > 0 &&
        busy_holds > 0 && busy_limits > 0) begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
