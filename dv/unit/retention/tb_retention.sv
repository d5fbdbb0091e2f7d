`timescale 1ns / 1ps

module tb_retention;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;
  parameter int unsigned RANDOM_FRAMES = 3000;

  localparam int NONE = -1;
  localparam int MAX_CYCLES = 2000000;
  localparam int LAG = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // stimulus
  logic        [           3:0]               sb_data;
  logic                                       sb_strobe;
  logic                                       resync;
  logic        [RET_TIME_W-1:0]               window;
  logic        [RET_TIME_W-1:0]               urgent;
  logic        [RET_TIME_W-1:0]               soon;
  logic                                       direct_valid;
  weak_row_t                                  direct_row;
  logic        [ NUM_BANKS-1:0]               bank_open;
  logic        [ NUM_BANKS-1:0]               bank_busy;
  logic        [ NUM_BANKS-1:0]               bank_ready;
  logic        [ NUM_BANKS-1:0][ROW_BITS-1:0] open_row;
  row_cmd_t                                   ack_cmd;
  logic                                       gnt;
  row_cmd_t                                   gnt_cmd;

  // design outputs
  logic                                       frame_valid;
  weak_row_t                                  frame;
  logic                                       crc_err;
  logic                                       seq_gap;
  logic                                       rx_idle;
  logic                                       push_valid;
  weak_row_t                                  push_row;
  logic                                       push_ready;
  logic                                       req_valid;
  row_cmd_t                                   req_cmd;
  logic                                       req_urgent;
  logic                                       req_high;
  logic                                       dlq_empty;
  logic                                       dlq_soon;
  logic                                       dlq_missed;
  dlq_status_t                                dlq_status;

  bhm_sb_rx u_rx (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sb_data_i    (sb_data),
      .sb_strobe_i  (sb_strobe),
      .resync_i     (resync),
      .frame_valid_o(frame_valid),
      .frame_o      (frame),
      .crc_err_o    (crc_err),
      .seq_gap_o    (seq_gap),
      .idle_o       (rx_idle)
  );

  // frames go to the queue as in message mode; the direct port stands in for the wheel
  assign push_valid = frame_valid || direct_valid;
  assign push_row   = frame_valid ? frame : direct_row;

  bhm_dlq #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_dlq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .window_i     (window),
      .urgent_i     (urgent),
      .soon_i       (soon),
      .push_valid_i (push_valid),
      .push_row_i   (push_row),
      .push_ready_o (push_ready),
      .bank_open_i  (bank_open),
      .open_row_i   (open_row),
      .bank_busy_i  (bank_busy),
      .bank_ready_i (bank_ready),
      .ack_row_cmd_i(ack_cmd),
      .req_valid_o  (req_valid),
      .req_cmd_o    (req_cmd),
      .req_urgent_o (req_urgent),
      .req_high_o   (req_high),
      .req_gnt_i    (gnt),
      .empty_o      (dlq_empty),
      .soon_o       (dlq_soon),
      .missed_o     (dlq_missed),
      .status_o     (dlq_status)
  );

  int cycle;
  int errors;
  int checks;

  function automatic void fail(string msg);
    errors++;
    $error("tb: %s at cycle %0d", msg, cycle);
    if (errors >= 50) $fatal(1, "tb: stopping after %0d errors", errors);
  endfunction

  function automatic void expect_eq(int got, int want, string what);
    checks++;
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endfunction

  // CRC-8, x^8 + x^2 + x + 1, bit-serial over the 40 bits ahead of the CRC field
  function automatic logic [7:0] crc8(logic [39:0] bits);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 39; i >= 0; i--) begin
      if (crc[7] ^ bits[i]) crc = {crc[6:0], 1'b0} ^ 8'h07;
      else crc = {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [47:0] make_frame(int seq, int bank, int row);
    logic [39:0] head;
    head = {4'b1010, 4'b0001, 8'(seq), 5'(bank), 3'b000, 16'(row)};
    return {head, crc8(head)};
  endfunction

  // receiver model

  bit               m_busy;
  int               m_count;
  int               m_gap;
  logic      [47:0] m_bits;
  int               m_expected;
  bit               m_expected_valid;
  bit               e_frame;
  bit               e_crc;
  bit               e_gap;
  weak_row_t        e_row;
  bit               e_idle;
  int               n_frames;
  int               n_crc;
  int               n_gaps;
  int               n_overflow;

  function automatic void rx_model_reset();
    m_busy = 0;
    m_count = 0;
    m_gap = 0;
    m_bits = '0;
    m_expected = 0;
    m_expected_valid = 0;
    e_frame = 0;
    e_crc = 0;
    e_gap = 0;
    e_row = '0;
    e_idle = 1;
  endfunction

  function automatic void rx_model_step();
    e_frame = 0;
    e_crc   = 0;
    e_gap   = 0;
    if (sb_strobe) begin
      if (!m_busy) begin
        m_busy  = 1;
        m_count = 0;
      end
      m_bits = {m_bits[43:0], sb_data};
      m_count++;
      m_gap = 0;
      if (m_count == SB_NIBBLES) begin
        m_busy = 0;
        if (m_bits[47:44] == 4'b1010 && m_bits[43:40] == 4'b0001 && crc8(
                m_bits[47:8]
            ) == m_bits[7:0]) begin
          e_frame = 1;
          e_row   = '{bank: m_bits[31:27], row: m_bits[23:8]};
          if (m_expected_valid && int'(m_bits[39:32]) != m_expected) e_gap = 1;
          m_expected = (int'(m_bits[39:32]) + 1) % 256;
          m_expected_valid = 1;
        end else begin
          e_crc = 1;
        end
      end
    end else if (m_busy) begin
      m_gap++;
      if (m_gap > 4) begin
        m_busy = 0;
        e_crc  = 1;
      end
    end
    if (resync) m_expected_valid = 0;
    e_idle = !m_busy;
  endfunction

  // queue model, entries in arrival order

  typedef struct {
    int bank;
    int row;
    int deadline;
    bit retired;
    int retire_edge;
    bit issued;
    bit missed_seen;
    int due_since;
  } entry_t;

  entry_t q                [        $];
  int     m_now;
  int     window_prev;
  int     m_peak;
  int     oldest_hist      [      LAG];
  int     offer_hist       [      LAG];
  int     urgent_offer_hist[      LAG];
  bit     urgent_wide      [  LAG + 2];
  bit     gnt_prev;
  bit     soon_hist        [      LAG];
  bit     urgent_hist      [      LAG];
  bit     tb_open_prev     [NUM_BANKS];
  int     tb_row_prev      [NUM_BANKS];
  int     n_missed;
  int     n_urgent_req;
  int     n_retired_host;
  int     n_passed_over;

  function automatic int oldest_pending();
    foreach (q[k]) if (!q[k].retired) return k;
    return NONE;
  endfunction

  function automatic int oldest_offer();
    foreach (q[k]) if (!q[k].retired && !q[k].issued) return k;
    return NONE;
  endfunction

  // outside urgency, the oldest candidate whose bank is closed, ready and not busy with a
  // refresh, else the oldest whose bank is not busy, else the oldest candidate
  function automatic int normal_offer();
    foreach (q[k]) begin
      if (!q[k].retired && !q[k].issued && !bank_open[q[k].bank] && !bank_busy[q[k].bank] &&
          bank_ready[q[k].bank]) begin
        return k;
      end
    end
    foreach (q[k]) if (!q[k].retired && !q[k].issued && !bank_busy[q[k].bank]) return k;
    return oldest_offer();
  endfunction

  function automatic void dlq_model_reset();
    q.delete();
    m_now = 0;
    m_peak = 0;
    window_prev = int'(RET_DEFAULT.window);
    for (int i = 0; i < LAG; i++) begin
      oldest_hist[i] = NONE;
      offer_hist[i] = NONE;
      urgent_offer_hist[i] = NONE;
      soon_hist[i] = 0;
      urgent_hist[i] = 0;
    end
    for (int i = 0; i < LAG + 2; i++) urgent_wide[i] = 0;
    gnt_prev = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      tb_open_prev[b] = 0;
      tb_row_prev[b]  = 0;
    end
  endfunction

  // entry ids are positions in q, which shift when the front is freed, so the
  // history keeps (bank, row, deadline) instead
  function automatic int key_of(int k);
    return (k == NONE) ? NONE : q[k].deadline;
  endfunction

  function automatic bit in_history(int hist[LAG], int deadline);
    for (int i = 0; i < LAG; i++) if (hist[i] == deadline) return 1;
    return 0;
  endfunction

  // the queue's urgency reaches its pick a few cycles after the model's, so the offer of
  // either rule is accepted while the recent urgency had that value
  function automatic bit offer_allowed(int deadline);
    bit was_urgent;
    bit was_normal;
    was_urgent = 0;
    was_normal = 0;
    for (int i = 0; i < LAG + 2; i++) begin
      if (urgent_wide[i]) was_urgent = 1;
      else was_normal = 1;
    end
    if (was_urgent && in_history(urgent_offer_hist, deadline)) return 1;
    return was_normal && in_history(offer_hist, deadline);
  endfunction

  function automatic void check_request();
    int b;
    int found;
    bit urgent_seen;
    if (!req_valid) begin
      expect_eq(req_urgent, 0, "req_urgent_o without a request");
      expect_eq(req_high, 0, "req_high_o without a request");
      return;
    end
    checks++;
    if (gnt_prev) fail("request shown in the cycle after a grant");
    b = int'(req_cmd.bank);
    if (req_cmd.op == ROW_ACT && tb_open_prev[b]) fail("ACT requested for an open bank");
    if (req_cmd.op == ROW_PRE && !tb_open_prev[b]) fail("PRE requested for a closed bank");
    if (req_cmd.op != ROW_ACT && req_cmd.op != ROW_PRE) fail("request neither ACT nor PRE");

    // the oldest entry that is pending and not issued, as seen within the last cycles
    found = NONE;
    foreach (q[k]) begin
      if (q[k].bank == b && !q[k].issued && (!q[k].retired || q[k].retire_edge >= m_now - 2) &&
          (req_cmd.op == ROW_PRE || q[k].row == int'(req_cmd.row)) &&
          offer_allowed(
              q[k].deadline
          )) begin
        found = k;
        break;
      end
    end
    if (found == NONE) begin
      fail($sformatf(
           "request %0d bank %0d row %0d is not the entry the queue should offer",
           req_cmd.op,
           b,
           req_cmd.row
           ));
    end else begin
      if (req_cmd.op == ROW_PRE && tb_open_prev[b] && tb_row_prev[b] == q[found].row)
        fail("PRE requested for a bank open on the entry's own row");
      if (found != oldest_offer()) n_passed_over++;
    end
    expect_eq(req_high, q.size() > DLQ_DEPTH / 2, "req_high_o");
    checks++;
    // The urgency is registered with the request from flags that hold through the retire cycle
    // of their entry, so it may be one cycle older than the soon flag.
    urgent_seen = 0;
    for (int i = 0; i <= LAG; i++) if (urgent_wide[i] == req_urgent) urgent_seen = 1;
    if (!urgent_seen) fail("req_urgent_o disagrees with the oldest slack");
    if (req_urgent) n_urgent_req++;
  endfunction

  function automatic bit in_bits(bit hist[LAG], bit value);
    for (int i = 0; i < LAG; i++) if (hist[i] == value) return 1;
    return 0;
  endfunction

  // a missed event names the oldest pending entry whose deadline has come; the queue sees
  // retirements and its clock a cycle or two late, so the first two entries still
  // pending a few edges ago may be named
  function automatic void check_missed();
    int k;
    if (dlq_missed) begin
      int hit;
      int seen;
      hit  = NONE;
      seen = 0;
      foreach (q[j]) begin
        if (q[j].retired && q[j].retire_edge < m_now - 3) continue;
        if (seen == 2) break;
        seen++;
        if (!q[j].missed_seen && q[j].deadline <= m_now - 1 &&
            (!q[j].retired || q[j].retire_edge >= m_now - 1)) begin
          hit = j;
          break;
        end
      end
      if (hit == NONE) fail("missed_o without the oldest pending entry past its deadline");
      else q[hit].missed_seen = 1;
      n_missed++;
    end
    k = oldest_pending();
    if (k != NONE && !q[k].missed_seen && q[k].deadline <= m_now) begin
      if (q[k].due_since == NONE) q[k].due_since = m_now;
      else if (m_now - q[k].due_since > LAG + 1) begin
        fail($sformatf("missed deadline of bank %0d row %0d not reported", q[k].bank, q[k].row));
        q[k].missed_seen = 1;
      end
    end
  endfunction

  function automatic void dlq_model_edge();
    int slack;
    int k;
    bit push_take;

    // outputs of this cycle against the model as it stood
    expect_eq(push_ready, q.size() < DLQ_DEPTH, "push_ready_o");
    expect_eq(int'(dlq_status.count), q.size(), "status count");
    expect_eq(int'(dlq_status.peak), m_peak, "status peak");
    expect_eq(dlq_empty, q.size() == 0, "empty_o");
    check_request();
    checks++;
    if (!in_bits(soon_hist, dlq_soon))
      fail($sformatf(
           "soon_o disagrees with the oldest slack (%0d%0d%0d), %0d entries",
           soon_hist[0],
           soon_hist[1],
           soon_hist[2],
           q.size()
           ));
    check_missed();
    if (q.size() > m_peak) m_peak = q.size();

    // free entries retired at earlier edges, in arrival order
    while (q.size() > 0 && q[0].retired && q[0].retire_edge < m_now) void'(q.pop_front());

    // grant of an ACT marks the entry issued
    if (gnt && gnt_cmd.op == ROW_ACT) begin
      k = NONE;
      foreach (q[j]) begin
        if (!q[j].retired && !q[j].issued && q[j].bank == int'(gnt_cmd.bank) &&
            q[j].row == int'(gnt_cmd.row)) begin
          k = j;
          break;
        end
      end
      if (k != NONE) q[k].issued = 1;
    end

    // acknowledged ACTs retire every entry of their row
    if (ack_cmd.op == ROW_ACT) begin
      foreach (q[j]) begin
        if (!q[j].retired && q[j].bank == int'(ack_cmd.bank) && q[j].row == int'(ack_cmd.row)) begin
          q[j].retired = 1;
          q[j].retire_edge = m_now;
        end
      end
    end

    // pushes; a row that is open, or acknowledged now, needs no entry
    push_take = push_valid && q.size() < DLQ_DEPTH;
    if (frame_valid && !push_take) n_overflow++;
    if (push_take) begin
      int b;
      int r;
      b = int'(push_row.bank) % NUM_BANKS;
      r = int'(push_row.row) % (1 << ROW_BITS);
      if (!(bank_open[b] && int'(open_row[b]) == r) &&
          !(ack_cmd.op == ROW_ACT && int'(ack_cmd.bank) == b && int'(ack_cmd.row) == r)) begin
        entry_t e;
        e.bank = b;
        e.row = r;
        e.deadline = m_now + window_prev;
        e.retired = 0;
        e.retire_edge = NONE;
        e.issued = 0;
        e.missed_seen = 0;
        e.due_since = NONE;
        q.push_back(e);
      end
    end

    // slack of the oldest pending entry in the state just formed, at the next cycle
    for (int i = LAG - 1; i > 0; i--) begin
      oldest_hist[i] = oldest_hist[i-1];
      offer_hist[i] = offer_hist[i-1];
      urgent_offer_hist[i] = urgent_offer_hist[i-1];
      soon_hist[i] = soon_hist[i-1];
      urgent_hist[i] = urgent_hist[i-1];
    end
    k = oldest_pending();
    oldest_hist[0] = key_of(k);
    offer_hist[0] = key_of(normal_offer());
    urgent_offer_hist[0] = key_of(oldest_offer());
    slack = (k == NONE) ? 0 : q[k].deadline - (m_now + 1);
    soon_hist[0] = k != NONE && slack < int'(soon);
    urgent_hist[0] = k != NONE && slack < int'(urgent);
    for (int i = LAG + 1; i > 0; i--) urgent_wide[i] = urgent_wide[i-1];
    urgent_wide[0] = urgent_hist[0];
    gnt_prev = gnt;
    window_prev = int'(window);
    for (int b = 0; b < NUM_BANKS; b++) begin
      tb_open_prev[b] = bank_open[b];
      tb_row_prev[b]  = int'(open_row[b]);
    end
    m_now++;
  endfunction

  // checks at every edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (frame_valid || crc_err || seq_gap || !rx_idle || req_valid || dlq_missed ||
          !push_ready || !dlq_empty || dlq_status != '0)
        fail($sformatf(
             "output active in reset: %b%b%b%b%b%b%b%b %p",
             frame_valid,
             crc_err,
             seq_gap,
             rx_idle,
             req_valid,
             dlq_missed,
             push_ready,
             dlq_empty,
             dlq_status
             ));
      rx_model_reset();
      dlq_model_reset();
    end else begin
      expect_eq(frame_valid, e_frame, "frame_valid_o");
      expect_eq(crc_err, e_crc, "crc_err_o");
      expect_eq(seq_gap, e_gap, "seq_gap_o");
      expect_eq(rx_idle, e_idle, "idle_o");
      if (frame_valid && e_frame && frame != e_row) fail("frame fields differ");
      if (frame_valid) n_frames++;
      if (crc_err) n_crc++;
      if (seq_gap) n_gaps++;
      dlq_model_edge();
      rx_model_step();
    end
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "tb: cycle limit reached");
  end

  // base die: frames with optional gaps, corruption and drops

  int tx_seq;

  // The sideband and the direct port are written by blocking assignments in the low half of
  // the clock cycle. Verilator keeps only the first of two nonblocking writes to a variable in
  // one time step of a task, which lost the first nibble of a frame or a direct push whenever
  // one ended and the next began at the same edge.
  task automatic low_phase();
    if (clk) @(negedge clk);
  endtask

  task automatic drive_sb(logic strobe, logic [3:0] data);
    low_phase();
    sb_strobe = strobe;
    sb_data   = data;
  endtask

  task automatic send_frame(logic [47:0] bits, int max_gap, int cut_at = NONE);
    for (int n = 0; n < SB_NIBBLES; n++) begin
      int gap;
      if (n == cut_at) begin
        drive_sb(1'b0, sb_data);
        repeat (6) @(posedge clk);
        return;
      end
      gap = (n == 0 || max_gap == 0) ? 0 : $urandom_range(0, max_gap);
      if (gap > 0) begin
        drive_sb(1'b0, 4'($urandom()));
        repeat (gap) @(posedge clk);
      end
      drive_sb(1'b1, bits[47-4*n-:4]);
      @(posedge clk);
    end
    drive_sb(1'b0, sb_data);
  endtask

  // a frame of a random kind; weak rows come from a small set so that host ACTs meet them
  task automatic random_frame(int bad_pct, int drop_pct, int cut_pct);
    logic [47:0] bits;
    int bank;
    int row;
    int roll;
    bank = $urandom_range(0, NUM_BANKS - 1);
    row  = $urandom_range(0, 15) * 97;
    bits = make_frame(tx_seq, bank, row);
    roll = $urandom_range(0, 99);
    if (roll < drop_pct) begin
      tx_seq = (tx_seq + 1 + $urandom_range(0, 3)) % 256;
      bits   = make_frame(tx_seq, bank, row);
    end
    roll = $urandom_range(0, 99);
    if (roll < bad_pct) bits[$urandom_range(0, 47)] ^= 1'b1;
    roll = $urandom_range(0, 99);
    if (roll < cut_pct) send_frame(bits, 2, $urandom_range(1, SB_NIBBLES - 1));
    else send_frame(bits, $urandom_range(0, 1) ? 0 : 4);
    tx_seq = (tx_seq + 1) % 256;
    repeat ($urandom_range(0, 8)) @(posedge clk);
  endtask

  // scheduler and host stand-in: grants, host row commands and acknowledgements

  localparam int ACK_LAT = 8;

  int       gnt_pct;
  int       host_pct;
  int       busy_pct;
  int       drop_ack_next;
  row_cmd_t ack_pipe      [ACK_LAT];
  row_cmd_t chosen;
  bit       force_pending;
  row_cmd_t force_q;

  assign ack_cmd = ack_pipe[ACK_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt = 1'b0;
      force_pending = 0;
      bank_open  <= '0;
      bank_busy  <= '0;
      bank_ready <= '1;
      open_row   <= '0;
      foreach (ack_pipe[i]) ack_pipe[i] <= '0;
    end else begin
      chosen = '0;
      if (gnt) begin
        chosen = gnt_cmd;
      end else if (force_pending) begin
        chosen = force_q;
        force_pending = 0;
      end else if ($urandom_range(0, 99) < host_pct) begin
        int b;
        b = $urandom_range(0, NUM_BANKS - 1);
        if (bank_open[b]) chosen = '{op: ROW_PRE, bank: MAX_BANK_W'(b), row: '0, par: 1'b0};
        else
          chosen = '{
              op: ROW_ACT,
              bank: MAX_BANK_W'(b),
              row: MAX_ROW_W'($urandom_range(0, 15) * 97),
              par: 1'b0
          };
        if (chosen.op == ROW_ACT) n_retired_host++;
      end
      if (chosen.op == ROW_ACT) begin
        bank_open[chosen.bank] <= 1'b1;
        open_row[chosen.bank]  <= ROW_BITS'(chosen.row);
      end else if (chosen.op == ROW_PRE) begin
        bank_open[chosen.bank] <= 1'b0;
      end
      if ($urandom_range(0, 99) < busy_pct) begin
        int b;
        b = $urandom_range(0, NUM_BANKS - 1);
        bank_busy[b] <= !bank_busy[b];
      end
      if ($urandom_range(0, 99) < busy_pct) begin
        int b;
        b = $urandom_range(0, NUM_BANKS - 1);
        bank_ready[b] <= !bank_ready[b];
      end
      ack_pipe[0] <= chosen;
      if (chosen.op == ROW_ACT && drop_ack_next > 0) begin
        ack_pipe[0] <= '0;
        drop_ack_next--;
      end
      for (int i = 1; i < ACK_LAT; i++) ack_pipe[i] <= ack_pipe[i-1];
    end
  end

  // The choice is made in the cycle of the request and the grant follows a cycle later from the
  // scheduler's command register, naming the request of the choice cycle. Nothing is chosen
  // while a grant is in the register, as the tracker's mask for the command in flight does.
  // With queued hits in every open bank, the scheduler takes a weak-row PRE only when it is
  // urgent.
  bit       hits_everywhere;
  row_cmd_t granted         [$];
  bit       choice;
  row_cmd_t choice_cmd;

  always @(negedge clk) begin
    if (!rst_n) begin
      gnt = 1'b0;
      choice = 1'b0;
      gnt_cmd = '0;
    end else begin
      gnt = choice;
      gnt_cmd = choice_cmd;
      choice = !gnt && req_valid && $urandom_range(0, 99) < gnt_pct &&
          !(hits_everywhere && req_cmd.op == ROW_PRE && !req_urgent);
      choice_cmd = req_cmd;
      if (choice) granted.push_back(req_cmd);
    end
  end

  // test control

  task automatic start_test(string name);
    $display("tb: test %s", name);
    @(negedge clk);
    rst_n = 1'b0;
    sb_strobe = 1'b0;
    sb_data = '0;
    resync = 1'b0;
    direct_valid = 1'b0;
    direct_row = '0;
    window = RET_DEFAULT.window;
    urgent = RET_DEFAULT.urgent;
    soon = RET_DEFAULT.urgent + 24'd400;
    gnt_pct = 50;
    host_pct = 10;
    busy_pct = 0;
    hits_everywhere = 0;
    drop_ack_next = 0;
    tx_seq = $urandom_range(0, 255);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic push_direct(int bank, int row);
    low_phase();
    direct_row   = '{bank: MAX_BANK_W'(bank), row: MAX_ROW_W'(row)};
    direct_valid = 1'b1;
    do @(posedge clk); while (!push_ready);
    low_phase();
    direct_valid = 1'b0;
  endtask

  task automatic wait_empty(int limit);
    int guard;
    guard = 0;
    while (!dlq_empty && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (!dlq_empty) fail("deadline queue did not drain");
  endtask

  task automatic test_frames();
    int frames0;
    int crc0;
    int gaps0;
    start_test("frames");
    gnt_pct  = 60;
    busy_pct = 5;
    for (int n = 0; n < RANDOM_FRAMES; n++) random_frame(10, 10, 5);
    repeat (20) @(posedge clk);
    wait_empty(200000);
    $display("tb: frames %0d good, %0d CRC errors, %0d sequence gaps, %0d overflows", n_frames,
             n_crc, n_gaps, n_overflow);
    if (n_frames == 0 || n_crc == 0 || n_gaps == 0) fail("random frames missed a kind of event");

    // resync: the next good frame sets the expected number without a gap
    @(negedge clk);
    resync = 1'b1;
    @(negedge clk);
    resync  = 1'b0;
    frames0 = n_frames;
    gaps0   = n_gaps;
    send_frame(make_frame(10, 1, 5), 0);
    send_frame(make_frame(11, 1, 6), 0);
    @(negedge clk);
    resync = 1'b1;
    @(negedge clk);
    resync = 1'b0;
    send_frame(make_frame(200, 2, 7), 0);
    send_frame(make_frame(201, 2, 8), 0);
    send_frame(make_frame(203, 2, 9), 0);
    repeat (4) @(posedge clk);
    crc0 = n_crc;
    if (n_frames - frames0 != 5) fail("resync frames not all delivered");
    if (n_gaps - gaps0 != 1) fail("resync: expected a gap at frame 203 only");

    // a gap of four cycles is tolerated, five discard the frame
    crc0 = n_crc;
    frames0 = n_frames;
    send_gapped(make_frame(204, 3, 1), 4);
    send_gapped(make_frame(205, 3, 2), 5);
    repeat (8) @(posedge clk);
    if (n_frames - frames0 != 1 || n_crc - crc0 < 1) fail("strobe gap limit is not four cycles");
  endtask

  // every nibble after the first follows a gap of exactly the given length
  task automatic send_gapped(logic [47:0] bits, int gap);
    for (int n = 0; n < SB_NIBBLES; n++) begin
      if (n > 0) begin
        drive_sb(1'b0, sb_data);
        repeat (gap) @(posedge clk);
      end
      drive_sb(1'b1, bits[47-4*n-:4]);
      @(posedge clk);
    end
    drive_sb(1'b0, sb_data);
  endtask

  task automatic test_full();
    start_test("full_queue");
    gnt_pct  = 0;
    host_pct = 0;
    for (int n = 0; n < DLQ_DEPTH; n++) push_direct(n % NUM_BANKS, 100 + n);
    @(posedge clk);
    if (push_ready) fail("queue with 64 entries still ready");
    if (!req_high) fail("full queue not above host misses");

    // frames meet a full queue and are dropped
    for (int n = 0; n < 4; n++) send_frame(make_frame(n, 1, 3000 + n), 0);
    repeat (4) @(posedge clk);
    if (n_overflow != 4)
      fail($sformatf("%0d frames dropped at a full queue, expected 4", n_overflow));

    // out-of-order retirement frees nothing until the oldest goes
    force_host_act(5 % NUM_BANKS, 105);
    force_host_act(9 % NUM_BANKS, 109);
    repeat (ACK_LAT + 4) @(posedge clk);
    if (push_ready) fail("entries retired behind the oldest freed the ring");
    force_host_act(0, 100);
    repeat (ACK_LAT + 4) @(posedge clk);
    if (!push_ready) fail("retiring the oldest entry did not free the ring");
    gnt_pct  = 80;
    host_pct = 5;
    wait_empty(100000);
    if (dlq_status.peak != 7'(DLQ_DEPTH)) fail("peak is not 64");
  endtask

  // a host ACT of one row, standing in for the scheduler, while no grant is given
  task automatic force_host_act(int bank, int row);
    int pct;
    pct = host_pct;
    host_pct = 0;
    @(negedge clk);
    while (bank_open[bank]) begin
      force_cmd('{op: ROW_PRE, bank: MAX_BANK_W'(bank), row: '0, par: 1'b0});
    end
    force_cmd('{op: ROW_ACT, bank: MAX_BANK_W'(bank), row: MAX_ROW_W'(row), par: 1'b0});
    host_pct = pct;
  endtask

  task automatic force_cmd(row_cmd_t cmd);
    force_q = cmd;
    force_pending = 1;
    while (force_pending) @(negedge clk);
  endtask

  task automatic test_urgency();
    start_test("urgency_missed");
    window = 24'd400;
    urgent = 24'd300;
    soon = 24'd350;
    gnt_pct = 0;
    host_pct = 0;
    @(posedge clk);
    for (int n = 0; n < 6; n++) push_direct(n % NUM_BANKS, 200 + n);
    repeat (500) @(posedge clk);
    if (n_missed != 1)
      fail($sformatf("%0d missed events while the oldest waits, expected 1", n_missed));
    if (n_urgent_req == 0) fail("late entries never requested as urgent");

    // a lost acknowledgement leaves the oldest entry issued, never offered again, and
    // every younger entry in use behind it
    drop_ack_next = 1;
    gnt_pct = 100;
    repeat (200) @(posedge clk);
    if (dlq_status.count != 7'd6) fail("entries behind a pending oldest entry were freed");
    if (req_valid) fail("issued entry offered again");
    if (n_missed != 1) fail("younger entries reported while the oldest is pending");
    force_host_act(0, 200);
    wait_empty(200);

    // entries that become the oldest after their deadline are reported then
    gnt_pct = 0;
    for (int n = 0; n < 3; n++) push_direct(6 + n, 300 + n);
    repeat (450) @(posedge clk);
    gnt_pct = 100;
    wait_empty(400);
    $display("tb: %0d missed events", n_missed);
    if (n_missed < 3) fail("late entries not reported as they became the oldest");
  endtask

  // the oldest entry's bank is open on another row with queued hits, so only an urgent PRE
  // may close it; younger entries in closed banks go first until the oldest turns urgent
  task automatic test_open_oldest();
    int first_act;
    int pres;
    int urgent0;
    start_test("open_oldest");
    window   = 24'd1200;
    urgent   = 24'd400;
    soon     = 24'd500;
    gnt_pct  = 0;
    host_pct = 0;
    force_host_act(0, 500);
    push_direct(0, 600);
    for (int n = 1; n < 4; n++) push_direct(n, 700 + n);
    repeat (4) @(posedge clk);
    if (!req_valid || req_cmd.op != ROW_ACT || int'(req_cmd.bank) != 1)
      fail("younger entry with a closed bank not offered ahead of the open oldest");

    granted.delete();
    hits_everywhere = 1;
    gnt_pct = 100;
    repeat (60 + ACK_LAT) @(posedge clk);
    foreach (q[k]) begin
      if (q[k].bank == 0 && q[k].retired) fail("oldest entry served without urgency");
      if (q[k].bank != 0 && !q[k].retired)
        fail($sformatf("entry of closed bank %0d not served ahead of the oldest", q[k].bank));
    end
    if (dlq_status.count != 7'd4) fail("entries behind the open oldest were freed");
    pres = 0;
    foreach (granted[i]) if (granted[i].op != ROW_ACT) pres++;
    if (pres != 0) fail("non-urgent PRE granted");

    // more entries in closed banks wait while the oldest turns urgent
    gnt_pct = 0;
    for (int n = 4; n < 8; n++) push_direct(n, 800 + n);
    urgent0 = n_urgent_req;
    while (!(req_valid && req_urgent)) @(posedge clk);
    if (req_cmd.op != ROW_PRE || int'(req_cmd.bank) != 0)
      fail("urgent queue does not offer the oldest entry's PRE");
    granted.delete();
    gnt_pct = 100;
    repeat (80 + ACK_LAT) @(posedge clk);
    first_act = NONE;
    pres = 0;
    foreach (granted[i]) begin
      if (granted[i].op == ROW_PRE) pres++;
      if (granted[i].op == ROW_ACT && first_act == NONE) first_act = i;
    end
    if (first_act == NONE || int'(granted[first_act].bank) != 0 ||
        int'(granted[first_act].row) != 600)
      fail("urgent oldest entry not activated first");
    if (pres != 1 || granted[0].op != ROW_PRE || int'(granted[0].bank) != 0)
      fail("urgent oldest entry not opened by exactly one PRE of its bank");
    if (n_urgent_req == urgent0) fail("no urgent request seen");
    hits_everywhere = 0;
    wait_empty(2000);
    if (n_missed != 0) fail("open-oldest case missed a deadline");
  endtask

  // random frames while the host keeps many banks open and every open bank has queued hits
  task automatic test_open_banks();
    int passed0;
    start_test("open_banks");
    gnt_pct = 60;
    host_pct = 40;
    busy_pct = 10;
    hits_everywhere = 1;
    passed0 = n_passed_over;
    for (int n = 0; n < RANDOM_FRAMES / 4; n++) random_frame(0, 0, 0);
    hits_everywhere = 0;
    wait_empty(200000);
    $display("tb: %0d requests passed over an older entry", n_passed_over - passed0);
    if (n_passed_over == passed0) fail("no request passed over an older entry of an open bank");
  endtask

  task automatic test_reset();
    start_test("reset_mid_traffic");
    gnt_pct = 20;
    fork
      begin
        for (int n = 0; n < 200; n++) random_frame(5, 5, 0);
      end
      begin
        repeat (1200) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    repeat (20) @(posedge clk);
    wait_empty(200000);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    n_frames = 0;
    n_crc = 0;
    n_gaps = 0;
    n_overflow = 0;
    n_missed = 0;
    n_urgent_req = 0;
    n_retired_host = 0;
    n_passed_over = 0;
    sb_strobe = 1'b0;
    sb_data = '0;
    resync = 1'b0;
    direct_valid = 1'b0;
    direct_row = '0;
    rx_model_reset();
    dlq_model_reset();

    test_frames();
    n_overflow = 0;
    test_full();
    n_missed = 0;
    n_urgent_req = 0;
    test_urgency();
    n_missed = 0;
    test_open_oldest();
    test_open_banks();
    test_reset();

    $display("tb: %0d checks, %0d missed events, %0d urgent requests", checks, n_missed,
             n_urgent_req);
    if (checks == 0) fail("no checks ran");
    if (errors == 0) begin
      $display("tb: NUM_BANKS=%0d ROW_BITS=%0d", NUM_BANKS, ROW_BITS);
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $error("tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
