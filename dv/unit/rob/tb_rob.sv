module tb_rob;
  import bhm_pkg::*;

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned STREAM_LINES = 64;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned STALL_LIMIT = 5000;

  typedef enum int unsigned {
    DELIVER_RANDOM,
    DELIVER_IN_ORDER,
    DELIVER_PAIRED,
    DELIVER_BUNCHED
  } deliver_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // reset falls just after time zero so that the asynchronous reset sees an edge
  initial #0.1 rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // design under test
  logic                       alloc_valid;
  logic                       alloc_ready;
  logic      [  AXI_ID_W-1:0] alloc_id;
  logic      [   BEATS_W-1:0] alloc_beats;
  logic                       alloc_last;
  logic                       alloc_decerr;
  logic      [ ROB_IDX_W-1:0] alloc_idx;
  logic      [    NUM_PC-1:0] line_valid;
  rob_line_t [    NUM_PC-1:0] line;
  logic      [  AXI_ID_W-1:0] rid;
  logic      [AXI_DATA_W-1:0] rdata;
  logic      [           1:0] rresp;
  logic                       rlast;
  logic                       ruser;
  logic                       rvalid;
  logic                       rready;

  bhm_rob dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_valid_i (alloc_valid),
      .alloc_ready_o (alloc_ready),
      .alloc_id_i    (alloc_id),
      .alloc_beats_i (alloc_beats),
      .alloc_last_i  (alloc_last),
      .alloc_decerr_i(alloc_decerr),
      .alloc_idx_o   (alloc_idx),
      .line_valid_i  (line_valid),
      .line_i        (line),
      .s_axi_rid_o   (rid),
      .s_axi_rdata_o (rdata),
      .s_axi_rresp_o (rresp),
      .s_axi_rlast_o (rlast),
      .s_axi_ruser_o (ruser),
      .s_axi_rvalid_o(rvalid),
      .s_axi_rready_i(rready)
  );

  // traffic knobs
  int unsigned lines_target;
  int unsigned id_count;
  int unsigned alloc_pct;
  int unsigned deliver_pct;
  int unsigned rready_pct;
  int unsigned decerr_pct;
  int unsigned poison_pct;
  int unsigned multi_pct;
  int unsigned max_burst_lines;
  bit alloc_enable;
  bit deliver_enable;
  bit rready_force;
  deliver_mode_e deliver_mode;

  // expected state, one record per entry
  logic [LINE_W-1:0] exp_data[ROB_DEPTH];
  logic [AXI_ID_W-1:0] exp_id[ROB_DEPTH];
  int unsigned exp_left[ROB_DEPTH];
  bit exp_last[ROB_DEPTH];
  bit exp_decerr[ROB_DEPTH];
  bit exp_poison[ROB_DEPTH];
  bit exp_live[ROB_DEPTH];
  bit exp_delivered[ROB_DEPTH];
  int unsigned id_order[logic [AXI_ID_W-1:0]][$];
  int unsigned pending[$];
  logic [AXI_ID_W-1:0] id_pool[$];

  int unsigned live_count;
  int unsigned allocated;
  int unsigned lines_returned;
  int unsigned beats_returned;
  int unsigned error_count;
  int unsigned paired_arrivals;
  int unsigned full_cycles;
  longint unsigned cycle;

  // beat timing of the measured stream
  bit measure;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  int unsigned measured_beats;
  longint unsigned first_line_cycle;
  bit first_line_seen;

  function automatic void fail(string msg);
    error_count++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int unsigned w = 0; w < LINE_W / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic void clear_model();
    for (int unsigned i = 0; i < ROB_DEPTH; i++) begin
      exp_live[i] = 1'b0;
      exp_delivered[i] = 1'b0;
    end
    id_order.delete();
    pending.delete();
    live_count = 0;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // cycle watchdog: the longest passing test takes about 250,000 cycles
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: no end after %0d cycles", cycle);
  end

  // watchdog on a stalled R channel
  int unsigned idle_cycles;

  always @(posedge clk) begin
    if (!rst_n || (rvalid && rready) || live_count == 0 || !rready_force && rready_pct == 0) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
    if (idle_cycles > STALL_LIMIT) begin
      fail($sformatf("no R beat for %0d cycles with %0d entries live", idle_cycles, live_count));
      $fatal(1, "FAIL hang");
    end
  end

  // splitter stand-in, bursts of lines for one ID
  int unsigned burst_left;
  logic [AXI_ID_W-1:0] burst_id;
  int unsigned burst_beats;

  task automatic next_alloc();
    if (burst_left == 0) begin
      burst_id = id_pool[$urandom_range(id_count-1)];
      burst_left = $urandom_range(max_burst_lines, 1);
      burst_beats = 1;
      if ($urandom_range(99) < multi_pct) begin
        burst_beats = ($urandom_range(9) == 0) ? $urandom_range(256, 1) : $urandom_range(8, 2);
      end
    end
    alloc_valid  <= 1'b1;
    alloc_id     <= burst_id;
    alloc_beats  <= BEATS_W'(burst_beats);
    alloc_last   <= (burst_left == 1);
    alloc_decerr <= ($urandom_range(99) < decerr_pct);
    burst_left--;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
      burst_left = 0;
    end else begin
      if (live_count == ROB_DEPTH) begin
        full_cycles++;
        if (alloc_ready) fail("alloc_ready with every entry live");
      end
      if (alloc_valid && alloc_ready) begin
        int unsigned idx;
        idx = 32'(alloc_idx);
        if (exp_live[idx]) fail($sformatf("entry %0d allocated twice", idx));
        exp_live[idx] = 1'b1;
        exp_delivered[idx] = 1'b0;
        exp_id[idx] = alloc_id;
        exp_left[idx] = 32'(alloc_beats);
        exp_last[idx] = alloc_last;
        exp_decerr[idx] = alloc_decerr;
        exp_poison[idx] = !alloc_decerr && ($urandom_range(99) < poison_pct);
        exp_data[idx] = alloc_decerr ? '0 : random_line();
        id_order[alloc_id].push_back(idx);
        if (!alloc_decerr) pending.push_back(idx);
        live_count++;
        allocated++;
      end
    end
    if (!alloc_valid || (alloc_ready && rst_n)) begin
      if (alloc_enable && allocated < lines_target && $urandom_range(99) < alloc_pct) begin
        next_alloc();
      end else begin
        alloc_valid <= 1'b0;
      end
    end
  end

  // pseudo channel stand-ins
  bit [NUM_PC-1:0] delivered_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
      delivered_last = '0;
    end else begin
      if (&line_valid) paired_arrivals++;
      for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
        if (line_valid[pc]) begin
          exp_delivered[line[pc].rob_idx] = 1'b1;
          if (measure && !first_line_seen) begin
            first_line_seen  = 1'b1;
            first_line_cycle = cycle;
          end
        end
        delivered_last[pc] = line_valid[pc];
      end
      line_valid <= '0;
      for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
        bit go;
        int unsigned pick;
        go = deliver_enable && pending.size() > 0;
        if (deliver_mode != DELIVER_BUNCHED) go = go && !delivered_last[pc];
        case (deliver_mode)
          DELIVER_RANDOM: go = go && ($urandom_range(99) < deliver_pct);
          DELIVER_IN_ORDER: go = go && (cycle % 64'(NUM_PC) == 64'(pc));
          DELIVER_PAIRED: go = go && (cycle % 2 == 0);
          // two lines back to back and two idle cycles, one line every two cycles on average
          DELIVER_BUNCHED: go = go && (cycle % 4 < 2);
          default: go = 1'b0;
        endcase
        if (go) begin
          pick = (deliver_mode == DELIVER_RANDOM) ? $urandom_range(pending.size() - 1) : 0;
          line_valid[pc] <= 1'b1;
          line[pc].rob_idx <= ROB_IDX_W'(pending[pick]);
          line[pc].poison <= exp_poison[pending[pick]];
          line[pc].data <= exp_data[pending[pick]];
          pending.delete(pick);
        end
      end
    end
  end

  // R channel checker
  bit r_stalled;
  logic [AXI_ID_W+AXI_DATA_W+4-1:0] r_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rvalid) fail("rvalid in reset");
      r_stalled = 1'b0;
    end else begin
      if (r_stalled && !(rvalid && {rid, rdata, rresp, rlast, ruser} == r_held)) begin
        fail("R payload changed or rvalid dropped before the handshake");
      end
      r_stalled = rvalid && !rready;
      r_held = {rid, rdata, rresp, rlast, ruser};
      if (rvalid && rready) begin
        if (!id_order.exists(rid) || id_order[rid].size() == 0) begin
          fail($sformatf("R beat for ID %h with nothing outstanding", rid));
        end else begin
          int unsigned idx;
          logic [1:0] resp_exp;
          idx = id_order[rid][0];
          resp_exp = exp_decerr[idx] ? AXI_RESP_DECERR :
              exp_poison[idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          if (!exp_decerr[idx] && !exp_delivered[idx]) begin
            fail($sformatf("entry %0d returned before its data arrived", idx));
          end
          if (rdata !== exp_data[idx]) fail($sformatf("ID %h entry %0d data mismatch", rid, idx));
          if (rresp !== resp_exp)
            fail($sformatf("ID %h rresp %0d, expected %0d", rid, rresp, resp_exp));
          if (ruser !== exp_poison[idx]) fail($sformatf("ID %h ruser %0b", rid, ruser));
          if (rlast !== (exp_last[idx] && exp_left[idx] == 1)) begin
            fail($sformatf("ID %h rlast %0b on entry %0d", rid, rlast, idx));
          end
          exp_left[idx]--;
          beats_returned++;
          if (exp_left[idx] == 0) begin
            void'(id_order[rid].pop_front());
            exp_live[idx] = 1'b0;
            live_count--;
            lines_returned++;
          end
          if (measure) begin
            if (measured_beats == 0) first_beat_cycle = cycle;
            last_beat_cycle = cycle;
            measured_beats++;
          end
        end
      end
    end
    rready <= rready_force || ($urandom_range(99) < rready_pct);
  end

  // test control
  task automatic defaults();
    lines_target = 2000;
    id_count = 8;
    alloc_pct = 80;
    deliver_pct = 60;
    rready_pct = 70;
    decerr_pct = 5;
    poison_pct = 5;
    multi_pct = 10;
    max_burst_lines = 8;
    alloc_enable = 1'b1;
    deliver_enable = 1'b1;
    rready_force = 1'b0;
    deliver_mode = DELIVER_RANDOM;
  endtask

  task automatic make_id_pool(int unsigned count);
    id_pool.delete();
    while (id_pool.size() < count) begin
      logic [AXI_ID_W-1:0] id = AXI_ID_W'($urandom());
      bit seen = 1'b0;
      foreach (id_pool[i]) if (id_pool[i] == id) seen = 1'b1;
      if (!seen) id_pool.push_back(id);
    end
    id_count = count;
  endtask

  task automatic do_reset();
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
  endtask

  task automatic drain();
    int unsigned waited = 0;
    alloc_enable   = 1'b0;
    deliver_enable = 1'b1;
    rready_force   = 1'b1;
    while ((live_count != 0 || alloc_valid) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (live_count != 0) fail($sformatf("%0d entries never returned", live_count));
    repeat (4) @(posedge clk);
    if (rvalid) fail("R beat after every entry returned");
  endtask

  task automatic run_lines();
    while (allocated < lines_target) @(posedge clk);
    drain();
  endtask

  task automatic stream_test();
    make_id_pool(1);
    max_burst_lines = STREAM_LINES;
    multi_pct = 0;
    decerr_pct = 0;
    poison_pct = 0;
    lines_target = STREAM_LINES;

    // all data present before R starts
    rready_pct = 0;
    deliver_mode = DELIVER_RANDOM;
    deliver_pct = 100;
    while (allocated < STREAM_LINES || pending.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    measure = 1'b1;
    rready_force = 1'b1;
    while (measured_beats < STREAM_LINES) @(posedge clk);
    check_stream("stored");
    measure = 1'b0;
    rready_force = 1'b0;
    drain();

    // data streaming in from both pseudo channels in turn
    allocated = 0;
    burst_left = 0;
    alloc_enable = 1'b0;
    deliver_enable = 1'b0;
    alloc_pct = 100;
    alloc_enable = 1'b1;
    while (allocated < STREAM_LINES) @(posedge clk);
    measure = 1'b1;
    measured_beats = 0;
    first_line_seen = 1'b0;
    rready_force = 1'b1;
    deliver_mode = DELIVER_IN_ORDER;
    deliver_enable = 1'b1;
    while (measured_beats < STREAM_LINES) @(posedge clk);
    check_stream("streamed");

    // an arriving head bypasses the data RAM and is on R in the next cycle
    $display("bypass: first beat %0d cycle after its line arrived",
             first_beat_cycle - first_line_cycle);
    if (first_beat_cycle - first_line_cycle != 1)
      fail("arriving head line did not bypass the data RAM");
    measure = 1'b0;
    drain();
  endtask

  task automatic check_stream(string name);
    longint unsigned span = last_beat_cycle - first_beat_cycle + 1;
    $display("DR-13 %s: %0d beats in %0d cycles", name, measured_beats, span);
    if (span != 64'(STREAM_LINES)) fail($sformatf("DR-13 %s stream took %0d cycles", name, span));
  endtask

  task automatic full_test();
    make_id_pool(6);
    deliver_enable = 1'b0;
    rready_pct = 0;
    alloc_pct = 100;
    lines_target = 1000;
    repeat (ROB_DEPTH + 20) @(posedge clk);
    if (live_count != ROB_DEPTH) fail($sformatf("only %0d entries live when full", live_count));
    if (alloc_ready) fail("alloc_ready high with the buffer full");
    deliver_enable = 1'b1;
    rready_pct = 30;
    run_lines();
  endtask

  task automatic reset_test();
    make_id_pool(10);
    lines_target = 100000;
    repeat (600 + $urandom_range(300)) @(posedge clk);
    alloc_pct = 100;
    do_reset();
    // the splitter stand-in presents a line in the first cycle after reset
    alloc_enable = 1'b1;
    @(posedge clk);
    if (!alloc_ready) fail("alloc_ready low in the first cycle after reset");
    alloc_pct = 80;
    lines_target = allocated + 1500;
    run_lines();
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    error_count = 0;
    allocated = 0;
    measure = 1'b0;
    measured_beats = 0;
    alloc_valid = 1'b0;
    alloc_id = '0;
    alloc_beats = BEATS_W'(1);
    alloc_last = 1'b0;
    alloc_decerr = 1'b0;
    line_valid = '0;
    line = '0;
    rready = 1'b0;
    defaults();
    alloc_enable = 1'b0;
    make_id_pool(id_count);
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    alloc_enable = 1'b1;

    case (test_name)
      "random": begin
        make_id_pool(12);
        run_lines();
      end
      "many_ids": begin
        make_id_pool(64);
        max_burst_lines = 3;
        lines_target = 3000;
        run_lines();
      end
      "single_id": begin
        make_id_pool(1);
        max_burst_lines = 64;
        rready_pct = 90;
        deliver_pct = 90;
        run_lines();
      end
      "idle": begin
        make_id_pool(4);
        alloc_pct = 5;
        deliver_pct = 100;
        rready_pct = 100;
        decerr_pct = 10;
        poison_pct = 25;
        lines_target = 600;
        run_lines();
      end
      "backpressure": begin
        make_id_pool(8);
        rready_pct = 15;
        multi_pct  = 30;
        run_lines();
      end
      "errors": begin
        make_id_pool(8);
        decerr_pct = 30;
        poison_pct = 30;
        multi_pct  = 20;
        run_lines();
      end
      "full":  full_test();
      "dr1": begin
        make_id_pool(8);
        alloc_pct = 100;
        deliver_mode = DELIVER_PAIRED;
        rready_pct = 60;
        lines_target = 1500;
        while (allocated < lines_target) @(posedge clk);
        deliver_mode = DELIVER_BUNCHED;
        lines_target = 3000;
        run_lines();
        $display("DR-1: %0d cycles with both pseudo channels delivering", paired_arrivals);
        if (paired_arrivals < lines_target / 8) fail("too few paired arrivals for DR-1");
      end
      "dr13":  stream_test();
      "reset": reset_test();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d lines, %0d beats, %0d cycles full, %0d errors", test_name, lines_returned,
             beats_returned, full_cycles, error_count);
    if (error_count != 0) $fatal(1, "FAIL %s", test_name);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
