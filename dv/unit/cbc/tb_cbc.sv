module tb_cbc #(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
);
  import bhm_pkg::*;

  localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES;
  localparam int unsigned ALIGN_DELAY = 2;
  localparam int unsigned STALL_LIMIT = 6000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned NUM_GROUPS = 7;
  localparam int unsigned BANK_CHOICES = 4;
  localparam int unsigned ROW_CHOICES = 3;
  localparam int unsigned GID_COUNT = BANK_CHOICES * ROW_CHOICES * NUM_GROUPS;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // reset falls just after time zero so that the asynchronous reset sees an edge
  initial #0.1 rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // design under test
  logic       [    NUM_ENTRIES-1:0]                 cbc_valid;
  txq_entry_t [    NUM_ENTRIES-1:0]                 cbc_entries;
  logic       [    NUM_ENTRIES-1:0]                 cbc_hit;
  logic       [    NUM_ENTRIES-1:0]                 cbc_fill;
  logic       [    NUM_ENTRIES-1:0]                 cbc_block;
  logic       [    NUM_ENTRIES-1:0][ CBC_IDX_W-1:0] cbc_idx;
  logic                                             cbc_stall;
  logic       [                1:0]                 ins_valid;
  logic       [                1:0][    QIDX_W-1:0] ins_idx;
  logic       [                1:0][MAX_BANK_W-1:0] ins_bank;
  logic       [                1:0][ MAX_ROW_W-1:0] ins_row;
  logic       [                1:0][    SLOT_W-1:0] ins_slot;
  col_issue_t                                       pick;
  logic                                             wb_valid;
  int_req_t                                         wb_req;
  logic                                             wb_ready;
  logic                                             wb_rd_en;
  logic       [      CBC_IDX_W-1:0]                 wb_rd_idx;
  logic       [        BURST_W-1:0]                 wb_rd_data;
  logic       [    BURST_BYTES-1:0]                 wb_rd_ben;
  logic                                             wb_ack_valid;
  logic       [      CBC_IDX_W-1:0]                 wb_ack_idx;
  logic                                             dep_valid;
  logic       [      CBC_IDX_W-1:0]                 dep_idx;
  logic       [                4:0]                 dep_pos;
  logic       [WORDS_PER_BURST-1:0]                 dep_word;
  logic       [WORDS_PER_BURST-1:0][   CHECK_W-1:0] dep_check;
  logic                                             dep_unpin;
  logic                                             fill_valid;
  logic       [      CBC_IDX_W-1:0]                 fill_idx;
  logic       [        BURST_W-1:0]                 fill_data;
  logic       [      CBC_IDX_W-1:0]                 look_idx;
  logic       [                4:0]                 look_pos;
  logic       [WORDS_PER_BURST-1:0][   CHECK_W-1:0] look_check;
  logic                                             unpin_valid;
  logic       [      CBC_IDX_W-1:0]                 unpin_idx;
  logic                                             inval_valid;
  logic       [      CBC_IDX_W-1:0]                 inval_idx;
  logic       [                4:0]                 inval_pos;
  logic                                             flush;
  logic                                             flush_busy;
  logic                                             stats_clear;
  cbc_stats_t                                       stats;

  // the pick reaches the cache from the scheduler's command register, a cycle after its choice
  col_issue_t                                       pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q    <= '0;
      pick_q.op <= COL_NOP;
    end else begin
      pick_q <= pick;
    end
  end

  bhm_cbc #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .valid_i       (cbc_valid),
      .entries_i     (cbc_entries),
      .ins_valid_i   (ins_valid),
      .ins_idx_i     (ins_idx),
      .ins_bank_i    (ins_bank),
      .ins_row_i     (ins_row),
      .ins_slot_i    (ins_slot),
      .hit_o         (cbc_hit),
      .fill_o        (cbc_fill),
      .block_o       (cbc_block),
      .idx_o         (cbc_idx),
      .stall_o       (cbc_stall),
      .pick_i        (pick_q),
      .wb_valid_o    (wb_valid),
      .wb_req_o      (wb_req),
      .wb_ready_i    (wb_ready),
      .wb_rd_en_i    (wb_rd_en),
      .wb_rd_idx_i   (wb_rd_idx),
      .wb_rd_data_o  (wb_rd_data),
      .wb_rd_ben_o   (wb_rd_ben),
      .wb_ack_valid_i(wb_ack_valid),
      .wb_ack_idx_i  (wb_ack_idx),
      .dep_valid_i   (dep_valid),
      .dep_idx_i     (dep_idx),
      .dep_pos_i     (dep_pos),
      .dep_word_i    (dep_word),
      .dep_check_i   (dep_check),
      .dep_unpin_i   (dep_unpin),
      .fill_valid_i  (fill_valid),
      .fill_idx_i    (fill_idx),
      .fill_data_i   (fill_data),
      .look_idx_i    (look_idx),
      .look_pos_i    (look_pos),
      .look_check_o  (look_check),
      .unpin_valid_i (unpin_valid),
      .unpin_idx_i   (unpin_idx),
      .inval_valid_i (inval_valid),
      .inval_idx_i   (inval_idx),
      .inval_pos_i   (inval_pos),
      .flush_i       (flush),
      .flush_busy_o  (flush_busy),
      .stats_clear_i (stats_clear),
      .stats_o       (stats)
  );

  longint unsigned cycle;
  int unsigned error_count;

  bit trace;

  function automatic void note(string msg);
    if (trace) $display("%0d: %s", cycle, msg);
  endfunction

  function automatic void fail(string msg);
    error_count++;
    $error("cycle %0d: %s", cycle, msg);
    if (error_count >= MAX_ERRORS) $fatal(1, "FAIL tb_cbc: stopping after %0d errors", error_count);
  endfunction

  // hsiao (72,64) code of the shared reference
  function automatic logic [CHECK_W-1:0] encode(logic [WORD_W-1:0] data);
    return bhm_ecc_ref_pkg::hsiao_encode(data);
  endfunction

  typedef struct packed {
    logic ce;
    logic ue;
    logic [WORD_W-1:0] data;
  } word_result_t;

  function automatic word_result_t decode(logic [WORD_W-1:0] data, logic [CHECK_W-1:0] check);
    word_result_t result;
    bhm_ecc_ref_pkg::hsiao_result_e kind;
    logic [WORD_W-1:0] fixed;
    logic [CHECK_W-1:0] syndrome;
    kind = bhm_ecc_ref_pkg::hsiao_decode(data, check, fixed, syndrome);
    result.data = fixed;
    result.ce = kind inside {bhm_ecc_ref_pkg::HSIAO_DATA_FIXED, bhm_ecc_ref_pkg::HSIAO_CHECK_FIXED};
    result.ue = kind == bhm_ecc_ref_pkg::HSIAO_UNCORRECTABLE;
    return result;
  endfunction

  // the design's code functions against the one above
  function automatic void check_ecc_package();
    for (int n = 0; n < 3000; n++) begin
      logic [WORD_W-1:0] data = {$urandom(), $urandom()};
      logic [CHECK_W-1:0] check = encode(data);
      bhm_ecc_pkg::ecc_word_t result;
      int a = $urandom_range(WORD_W + CHECK_W - 1);
      int b = (a + 1 + $urandom_range(WORD_W + CHECK_W - 2)) % (WORD_W + CHECK_W);
      logic [WORD_W+CHECK_W-1:0] flipped = {check, data};
      if (n < 16) data = n[0] ? '1 : '0;
      if (n < 16) check = encode(data);
      if (bhm_ecc_pkg::ecc_check(data) !== check)
        fail($sformatf(
             "ecc_check(%h) = %h, code gives %h", data, bhm_ecc_pkg::ecc_check(data), check));
      result = bhm_ecc_pkg::ecc_decode(data, check);
      if (result.ce !== 1'b0 || result.ue !== 1'b0 || result.synd !== '0 || result.data !== data)
        fail($sformatf(
             "ecc_decode of a code word %h/%h: ce %b ue %b", data, check, result.ce, result.ue));
      flipped = {check, data};
      flipped[a] = ~flipped[a];
      result = bhm_ecc_pkg::ecc_decode(flipped[WORD_W-1:0], flipped[WORD_W+:CHECK_W]);
      if (result.ce !== 1'b1 || result.ue !== 1'b0 || result.data !== data)
        fail($sformatf(
             "ecc_decode with bit %0d flipped in %h/%h: ce %b ue %b data %h",
             a,
             data,
             check,
             result.ce,
             result.ue,
             result.data
             ));
      if (result.synd !== (flipped[WORD_W+:CHECK_W] ^ encode(flipped[WORD_W-1:0])))
        fail($sformatf("ecc_decode syndrome %h with bit %0d flipped", result.synd, a));
      flipped[b] = ~flipped[b];
      result = bhm_ecc_pkg::ecc_decode(flipped[WORD_W-1:0], flipped[WORD_W+:CHECK_W]);
      if (result.ue !== 1'b1 || result.ce !== 1'b0)
        fail($sformatf(
             "ecc_decode with bits %0d and %0d flipped: ce %b ue %b", a, b, result.ce, result.ue));
      result = bhm_ecc_pkg::ecc_decode(data, check ^ CHECK_POISON);
      if (result.ue !== 1'b1)
        fail($sformatf("ecc_decode of a poisoned word %h: not uncorrectable", data));
    end
  endfunction

  // geometry of the lines in use
  int bank_choice[BANK_CHOICES];
  int row_choice [ ROW_CHOICES];

  function automatic int gid_bank(int gid);
    return bank_choice[gid/(ROW_CHOICES*NUM_GROUPS)];
  endfunction

  function automatic int gid_row(int gid);
    return row_choice[(gid/NUM_GROUPS)%ROW_CHOICES];
  endfunction

  function automatic int gid_group(int gid);
    return gid % NUM_GROUPS;
  endfunction

  function automatic int line_key(int bank, int row, int slot);
    return (bank << 21) | (row << 5) | slot;
  endfunction

  function automatic int group_key(int bank, int row, int group);
    return (bank << 21) | (row << 5) | group;
  endfunction

  // device memory and the newest check bytes of every line
  logic [LINE_W-1:0] dev_data[int];
  logic [BURST_W-1:0] dev_check[int];
  logic [WORDS_PER_LINE*CHECK_W-1:0] want_check[int];

  function automatic void init_device(bit fresh_data);
    for (int gid = 0; gid < GID_COUNT; gid++) begin
      int bank = gid_bank(gid);
      int row = gid_row(gid);
      int group = gid_group(gid);
      logic [BURST_W-1:0] burst = '0;
      for (int s = 4 * group; s < 4 * group + 4; s++) begin
        int key = line_key(bank, row, s);
        logic [LINE_W-1:0] line;
        logic [WORDS_PER_LINE*CHECK_W-1:0] checks;
        if (fresh_data || !dev_data.exists(key)) begin
          for (int w = 0; w < LINE_W / 32; w++) line[w*32+:32] = $urandom();
          dev_data[key] = line;
        end
        line = dev_data[key];
        for (int w = 0; w < WORDS_PER_LINE; w++) checks[w*8+:8] = encode(line[w*64+:64]);
        want_check[key] = checks;
        burst[(s%4)*64+:64] = checks;
      end
      dev_check[group_key(bank, row, group)] = burst;
    end
  endfunction

  // reference model of the cache
  typedef struct {
    bit valid;
    int bank;
    int row;
    int group;
    logic [BURST_BYTES-1:0] known;
    logic [BURST_BYTES-1:0] dirty;
    logic [BURST_BYTES-1:0] corrupt;
    logic [BURST_BYTES-1:0] back;
    logic [BURST_W-1:0] value;
    int pins;
    bit queued;
    bit flight;
  } cache_entry_t;

  cache_entry_t model[CBC_ENTRIES];
  logic [BURST_BYTES-1:0] fill_skip[CBC_ENTRIES][$];

  function automatic int find_entry(int bank, int row, int group);
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      if (model[k].valid && model[k].bank == bank && model[k].row == row && model[k].group == group)
        return k;
    end
    return -1;
  endfunction

  function automatic bit can_take(int k);
    if (!model[k].valid) return 1'b1;
    return model[k].dirty == '0 && !model[k].queued && !model[k].flight && model[k].pins == 0 &&
        fill_skip[k].size() == 0;
  endfunction

  function automatic logic [CBC_ENTRIES-1:0] take_mask();
    logic [CBC_ENTRIES-1:0] mask;
    for (int k = 0; k < CBC_ENTRIES; k++) mask[k] = can_take(k);
    return mask;
  endfunction

  function automatic void take_entry(int k, int bank, int row, int group);
    model[k].valid = 1'b1;
    model[k].bank = bank;
    model[k].row = row;
    model[k].group = group;
    model[k].known = '0;
    model[k].dirty = '0;
    model[k].corrupt = '0;
    model[k].back = '0;
    model[k].value = '0;
    model[k].pins = 0;
    model[k].queued = 1'b0;
    model[k].flight = 1'b0;
    fill_skip[k].delete();
  endfunction

  // model queue
  typedef struct {
    bit valid;
    entry_type_e etype;
    bit write;
    bit full;
    bit retried;
    bit fwd;
    burst_phase_e phase;
    rmw_state_e rmw;
    int bank;
    int row;
    int slot;
    longint order;
    longint ins_cycle;
    logic [LINE_BYTES-1:0] strobe;
    logic [LINE_W-1:0] wdata;
    logic [WORDS_PER_LINE-1:0] poison;
    bit hold;
    bit busy;
    bit again;
    int wait_cycles;
    int cidx;
    int inject;
    logic [LINE_W-1:0] rdata;
    logic [LINE_W-1:0] expect_data;
    logic [WORDS_PER_LINE*CHECK_W-1:0] rcheck;
    logic [WORDS_PER_LINE-1:0] rcorrupt;
  } queue_entry_t;

  queue_entry_t q[NUM_ENTRIES];
  longint order_count;

  function automatic void blank_entry(int i);
    q[i].valid = 1'b0;
    q[i].etype = ENTRY_READ;
    q[i].write = 1'b0;
    q[i].full = 1'b0;
    q[i].retried = 1'b0;
    q[i].fwd = 1'b0;
    q[i].phase = BURST_DATA0;
    q[i].rmw = RMW_NONE;
    q[i].bank = 0;
    q[i].row = 0;
    q[i].slot = 0;
    q[i].order = 0;
    q[i].ins_cycle = longint'(cycle);
    q[i].strobe = '0;
    q[i].wdata = '0;
    q[i].poison = '0;
    q[i].hold = 1'b0;
    q[i].busy = 1'b0;
    q[i].again = 1'b0;
    q[i].wait_cycles = 0;
    q[i].cidx = 0;
    q[i].inject = 0;
    q[i].rdata = '0;
    q[i].expect_data = '0;
    q[i].rcheck = '0;
    q[i].rcorrupt = '0;
  endfunction

  function automatic bit read_direction(int i);
    return !q[i].write && (q[i].etype == ENTRY_READ || q[i].rmw == RMW_READ);
  endfunction

  function automatic txq_entry_t to_txq(int i);
    txq_entry_t e;
    e = '0;
    e.etype = q[i].etype;
    e.write = q[i].write;
    e.full = q[i].full;
    e.retried = q[i].retried;
    e.fwd = q[i].fwd;
    e.ready = 1'b1;
    e.phase = q[i].phase;
    e.rmw = q[i].rmw;
    e.bank = MAX_BANK_W'(q[i].bank);
    e.row = MAX_ROW_W'(q[i].row);
    e.slot = SLOT_W'(q[i].slot);
    e.rob_idx = ROB_IDX_W'(i);
    e.wdb_idx = WDB_IDX_W'(i);
    return e;
  endfunction

  // pipeline around the cache
  typedef enum int unsigned {
    OP_READ,
    OP_WRITE,
    OP_WB
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    longint due;
    col_issue_t burst;
    bit replay;
    logic [BURST_W-1:0] data;
    logic [WORDS_PER_BURST-1:0] words;
    logic [WORDS_PER_BURST-1:0] poison;
    logic [BURST_BYTES-1:0] mask;
  } devop_t;

  typedef struct {
    longint due;
    int idx;
  } launch_t;

  typedef struct {
    longint due;
    col_issue_t burst;
    logic [BURST_W-1:0] data;
  } ret_t;

  typedef struct {
    longint due;
    int qidx;
  } line_end_t;

  typedef struct {
    longint due;
    devop_t op;
  } unacked_t;

  col_issue_t bursts[$];
  devop_t devops[$];
  launch_t launches[$];
  ret_t returns[$];
  line_end_t line_ends[$];
  unacked_t unacked[$];
  longint last_return;
  longint next_pick;
  bit replaying;
  longint replay_end;

  // write-back data as read at the launch stage, one cycle before it is checked
  logic [BURST_W-1:0] launch_pre;
  logic [BURST_W-1:0] launch_post;
  bit launch_seen;

  // traffic knobs
  bit running;
  int reset_left;
  int unsigned pick_pct;
  int unsigned rl_min;
  int unsigned rl_max;
  int unsigned ack_min;
  int unsigned ack_max;
  int unsigned replay_pct;
  int unsigned wb_ready_pct;
  int unsigned inject_pct;
  int unsigned poison_pct;
  int unsigned linger_max;
  int unsigned read_pct;
  int unsigned write_pct;
  int unsigned rmw_pct;
  int unsigned max_live;
  bit wb_lazy;

  // statistics and coverage
  longint last_progress;
  int unsigned retired;
  int unsigned fills_since_reset;
  int unsigned wbs_since_reset;
  int unsigned hits_since_reset;
  int unsigned misses_since_reset;
  int unsigned fill_held;
  int unsigned flushes;
  int unsigned flush_busy_cycles;
  int unsigned flush_ends;
  int unsigned stats_clears;
  int unsigned fills_on_hit;
  int unsigned fill_skips_cleaned;
  int unsigned fill_skips_valid;
  int unsigned wb_stall_takes;
  int unsigned block_pinned;
  int unsigned block_dirty;
  int unsigned stall_cycles;
  int unsigned retries;
  int unsigned corrected;
  int unsigned wb_replays;
  int unsigned data_replays;
  int unsigned decodes;
  int unsigned probes;
  int unsigned resets_in_traffic;
  int unsigned poisoned_reads;
  int unsigned wb_acks;
  int unsigned dep_unpin_pairs;
  int unsigned dep_fill_same;
  int unsigned fwd_picks;
  int unsigned uncovered_fills;
  int model_pins_max;
  int fill_pend_max;
  int fill_picks[CBC_ENTRIES];
  int unsigned scrub_fixed;
  int unsigned stall_compared;
  int unsigned busy_lookups;
  int unsigned wb_pick_with_dep;
  int unsigned scrub_pct;
  bit gid_used[GID_COUNT];
  int unsigned gids_cached;

  // expectations for the registered lookup outputs of the next cycle
  bit exp_ready;
  bit exp_seen[NUM_ENTRIES];
  bit exp_hit[NUM_ENTRIES];
  int exp_hit_entry[NUM_ENTRIES];
  bit exp_block[NUM_ENTRIES];
  bit exp_cmp_block[NUM_ENTRIES];
  bit exp_fill[NUM_ENTRIES];
  bit exp_cmp_fill[NUM_ENTRIES];
  logic [CBC_ENTRIES-1:0] exp_free;
  bit exp_no_entry[NUM_ENTRIES];

  // flush: requests from the test, writes picked and not yet deposited, the expected busy
  bit flush_req;
  bit stats_clear_req;
  int writes_open;
  bit exp_flush_busy;
  bit exp_flush_known;
  bit exp_stall;
  bit exp_stall_known;

  txq_entry_t prev_entries[NUM_ENTRIES];
  bit announced[NUM_ENTRIES];
  longint announced_order[NUM_ENTRIES];
  bit prev_valid[NUM_ENTRIES];
  logic [1:0] stall_history;
  bit wb_seen;
  int wb_late;
  int due_age[CBC_ENTRIES];
  int_req_t wb_seen_req;
  logic [BURST_BYTES-1:0] fill_flip;
  bit look_used;
  int look_q;
  int look_half;
  int probe_idx;

  function automatic void clear_pipeline();
    bursts.delete();
    devops.delete();
    launches.delete();
    returns.delete();
    line_ends.delete();
    unacked.delete();
    replaying   = 1'b0;
    last_return = 0;
    launch_seen = 1'b0;
  endfunction

  function automatic void clear_all();
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      model[k].valid  = 1'b0;
      model[k].pins   = 0;
      model[k].dirty  = '0;
      model[k].queued = 1'b0;
      model[k].flight = 1'b0;
      fill_skip[k].delete();
    end
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      q[i].valid = 1'b0;
      announced[i] = 1'b0;
      prev_valid[i] = 1'b0;
      exp_seen[i] = 1'b0;
    end
    clear_pipeline();
    wb_seen = 1'b0;
    wb_late = 0;
    foreach (due_age[k]) due_age[k] = 0;
    exp_ready = 1'b0;
    fills_since_reset = 0;
    wbs_since_reset = 0;
    hits_since_reset = 0;
    misses_since_reset = 0;
    writes_open = 0;
    exp_flush_busy = 1'b0;
    exp_flush_known = 1'b0;
    for (int g = 0; g < GID_COUNT; g++) gid_used[g] = 1'b0;
    gids_cached = 0;
  endfunction

  // fields beside a low valid are unknown, as they can be behind a register that
  // never loads them
  function automatic void idle_drive();
    cbc_valid = '0;
    cbc_entries = 'x;
    pick = 'x;
    pick.op = COL_NOP;
    wb_ready = 1'b0;
    wb_rd_en = 1'b0;
    wb_rd_idx = 'x;
    wb_ack_valid = 1'b0;
    wb_ack_idx = 'x;
    dep_valid = 1'b0;
    dep_idx = 'x;
    dep_pos = 'x;
    dep_word = 'x;
    dep_check = 'x;
    dep_unpin = 1'bx;
    fill_valid = 1'b0;
    fill_idx = 'x;
    fill_data = 'x;
    look_idx = '0;
    look_pos = '0;
    unpin_valid = 1'b0;
    unpin_idx = 'x;
    inval_valid = 1'b0;
    inval_idx = 'x;
    inval_pos = 'x;
    flush = 1'b0;
    stats_clear = 1'b0;
    ins_valid = '0;
    ins_idx = 'x;
    ins_bank = 'x;
    ins_row = 'x;
    ins_slot = 'x;
  endfunction

  function automatic int host_live();
    int n = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) if (q[i].valid) n++;
    return n;
  endfunction

  function automatic int queue_live();
    int n = 0;
    for (int i = 0; i < NUM_ENTRIES; i++) if (q[i].valid) n++;
    return n;
  endfunction

  function automatic void retire(int i);
    q[i].valid = 1'b0;
    retired++;
    last_progress = longint'(cycle);
  endfunction

  // a line request waits for every older request to its line
  function automatic bit line_blocked(int i);
    if (q[i].fwd || q[i].etype == ENTRY_CHECK_WB) return 1'b0;
    // two reads of one line run one after the other too, as in the queue
    for (int j = 0; j < NUM_ENTRIES; j++) begin
      if (j != i && q[j].valid && !q[j].fwd && q[j].etype != ENTRY_CHECK_WB &&
          q[j].bank == q[i].bank && q[j].row == q[i].row &&
          q[j].slot == q[i].slot && q[j].order < q[i].order)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit waiting_write(txq_entry_t e, int bank, int row, int group);
    if (e.bank != bank || e.row != row || e.slot[4:2] != group) return 1'b0;
    if (!(e.etype inside {ENTRY_WRITE, ENTRY_RMW, ENTRY_SCRUB})) return 1'b0;
    return !(e.write && e.phase == BURST_DONE);
  endfunction

  function automatic int burst_group(col_issue_t b);
    return b.check ? int'(b.col[2:0]) : int'(b.col[5:3]);
  endfunction

  // registered lookup outputs against the model of the previous cycle
  function automatic void compare_lookup();
    if (!exp_ready) return;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!exp_seen[i]) continue;
      if (cbc_hit[i] !== exp_hit[i]) begin
        fail($sformatf(
             "entry %0d: hit_o %b, model %b (bank %0d row %0d slot %0d)",
             i,
             cbc_hit[i],
             exp_hit[i],
             prev_entries[i].bank,
             prev_entries[i].row,
             prev_entries[i].slot
             ));
        continue;
      end
      if (exp_hit[i] && cbc_idx[i] !== CBC_IDX_W'(exp_hit_entry[i]))
        fail($sformatf(
             "entry %0d: idx_o %0d, model holds its group in entry %0d",
             i,
             cbc_idx[i],
             exp_hit_entry[i]
             ));
      if (exp_cmp_block[i]) begin
        if (cbc_block[i] !== exp_block[i])
          fail($sformatf(
               "entry %0d: block_o %b, model %b (free entries %b)",
               i,
               cbc_block[i],
               exp_block[i],
               exp_free
               ));
        else if (!exp_hit[i] && !exp_block[i] && (^cbc_idx[i] === 1'bx || !exp_free[cbc_idx[i]]))
          fail($sformatf(
               "entry %0d: idx_o %0d names an entry that cannot be taken (free %b)",
               i,
               cbc_idx[i],
               exp_free
               ));
      end
      if (exp_cmp_fill[i] && cbc_fill[i] !== exp_fill[i])
        fail($sformatf("entry %0d: fill_o %b, model %b", i, cbc_fill[i], exp_fill[i]));
    end
    if (exp_stall_known && exp_stall) stall_compared++;
    if (exp_stall_known && cbc_stall !== exp_stall)
      fail($sformatf("stall_o %b, model %b", cbc_stall, exp_stall));
  endfunction

  function automatic void compute_expected();
    bit stall_waiting = 1'b0;
    bit stall_pending = 1'b0;
    bit stall_any = 1'b0;
    bit all_pinned = 1'b1;
    bit all_dirty = 1'b1;
    exp_free = take_mask();
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      if (!model[k].valid || model[k].pins == 0) all_pinned = 1'b0;
      if (!model[k].valid || !(model[k].dirty != '0 || model[k].queued || model[k].flight))
        all_dirty = 1'b0;
    end
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      txq_entry_t e = cbc_entries[i];
      int k;
      exp_seen[i] = cbc_valid[i];
      exp_cmp_block[i] = 1'b0;
      exp_cmp_fill[i] = 1'b0;
      if (!cbc_valid[i]) continue;
      k = find_entry(int'(e.bank), int'(e.row), int'(e.slot[4:2]));
      exp_hit[i] = k >= 0;
      exp_hit_entry[i] = k;
      if (k >= 0 && (model[k].queued || model[k].flight)) busy_lookups++;
      exp_no_entry[i] = k < 0 && exp_free == '0;
      exp_block[i] = exp_no_entry[i];
      if (!e.fwd && e.phase == BURST_DATA0) exp_cmp_block[i] = 1'b1;
      if (e.phase == BURST_DATA0 && !e.write && (e.etype == ENTRY_READ || e.rmw == RMW_READ)) begin
        exp_cmp_fill[i] = 1'b1;
        if (e.fwd) exp_fill[i] = 1'b0;
        else if (k < 0) exp_fill[i] = 1'b1;
        else begin
          int pos = 8 * int'(e.slot[1:0]);
          logic [7:0] covered = model[k].known[pos+:8];
          foreach (fill_skip[k][f]) covered |= ~fill_skip[k][f][pos+:8];
          exp_fill[i] = covered != 8'hFF;
          if (exp_fill[i] && fill_skip[k].size() != 0 && !e.fwd) uncovered_fills++;
          // a fill beyond the seventh pending one on an entry is held back
          if (exp_fill[i] && fill_skip[k].size() >= 7) begin
            exp_block[i] = 1'b1;
            fill_held++;
          end
        end
      end
      if (exp_no_entry[i]) begin
        stall_any = 1'b1;
        if (!e.fwd && e.phase != BURST_DONE) stall_pending = 1'b1;
        if (!e.fwd && e.phase == BURST_DATA0) stall_waiting = 1'b1;
      end
    end
    exp_stall = stall_waiting;
    exp_stall_known = stall_waiting == stall_pending && stall_pending == stall_any;
    if (stall_waiting) begin
      stall_cycles++;
      if (all_pinned) block_pinned++;
      if (all_dirty) block_dirty++;
    end
    exp_ready = 1'b1;
  endfunction

  // A flush is busy from the cycle after its pulse until the queue holds no write, every
  // picked write has deposited and every dirty byte has been written back and acknowledged.
  function automatic bit flush_drained();
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!cbc_valid[i]) continue;
      if (cbc_entries[i].etype inside {ENTRY_WRITE, ENTRY_RMW, ENTRY_SCRUB} &&
          !(cbc_entries[i].write && cbc_entries[i].phase == BURST_DONE))
        return 1'b0;
    end
    if (writes_open != 0 || wb_valid !== 1'b0) return 1'b0;
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      if (model[k].valid && (model[k].dirty != '0 || model[k].queued || model[k].flight))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void predict_flush();
    bit drained = flush_drained();
    if (exp_flush_busy && drained) flush_ends++;
    exp_flush_busy  = flush || (exp_flush_busy && !drained);
    exp_flush_known = 1'b1;
  endfunction

  function automatic void compare_flush();
    if (!exp_flush_known) return;
    if (flush_busy !== exp_flush_busy)
      fail($sformatf("flush_busy_o %b, model %b", flush_busy, exp_flush_busy));
    if (exp_flush_busy) flush_busy_cycles++;
  endfunction

  // model updates for everything driven in this cycle, in the order the cache must apply them
  function automatic void apply_updates(bit wb_take, int take_idx);
    // an invalidation keeps the bytes dirty in this cycle, also when a write-back pick
    // cleans them at the same edge
    logic [BURST_BYTES-1:0] inval_keep = model[int'(inval_idx)].dirty;
    if (trace) begin
      if (pick.op != COL_NOP)
        note($sformatf(
             "pick q%0d %s b%0d r%0d col %0d first %b last %b check %b alloc %b cidx %0d",
             pick.qidx,
             pick.op.name(),
             pick.bank,
             pick.row,
             pick.col,
             pick.first,
             pick.last,
             pick.check,
             pick.alloc,
             pick.cidx
             ));
      if (fill_valid)
        note($sformatf(
             "fill e%0d skip %h known %h", fill_idx, fill_skip[fill_idx][0], model[fill_idx].known
             ));
      if (dep_valid)
        note($sformatf("dep e%0d pos %0d words %b unpin %b", dep_idx, dep_pos, dep_word, dep_unpin
             ));
      if (inval_valid) note($sformatf("inval e%0d pos %0d", inval_idx, inval_pos));
      if (unpin_valid) note($sformatf("unpin e%0d", unpin_idx));
      if (wb_ack_valid) note($sformatf("ack e%0d", wb_ack_idx));
      if (wb_take) note($sformatf("wb take e%0d", take_idx));
      if (wb_rd_en) note($sformatf("wb launch e%0d", wb_rd_idx));
    end
    if (pick.op != COL_NOP && pick.first && pick.op != COL_FWD) begin
      int k = int'(pick.cidx);
      if (pick.op inside {COL_RD, COL_RDA} || !pick.check) begin
        if (pick.alloc) take_entry(k, int'(pick.bank), int'(pick.row), burst_group(pick));
        if (pick.alloc) misses_since_reset++;
        else hits_since_reset++;
        if (!(pick.op inside {COL_RD, COL_RDA})) writes_open++;
        model[k].pins++;
        if (model[k].pins > model_pins_max) model_pins_max = model[k].pins;
        if (pick.op inside {COL_RD, COL_RDA} && pick.check) begin
          fill_skip[k].push_back(model[k].dirty);
          fill_picks[k]++;
          if (fill_skip[k].size() > fill_pend_max) fill_pend_max = fill_skip[k].size();
          fills_since_reset++;
        end
      end
    end
    if (fill_valid) begin
      int k = int'(fill_idx);
      logic [BURST_BYTES-1:0] skip = fill_skip[k].pop_front();
      for (int b = 0; b < BURST_BYTES; b++) begin
        if (skip[b] && !model[k].dirty[b]) fill_skips_cleaned++;
        if (skip[b] || model[k].known[b]) begin
          if (skip[b]) fill_skips_valid++;
          continue;
        end
        model[k].value[b*8+:8] = fill_data[b*8+:8];
        model[k].known[b] = 1'b1;
        model[k].corrupt[b] = fill_flip[b];
      end
    end
    if (dep_valid) begin
      int k = int'(dep_idx);
      for (int w = 0; w < WORDS_PER_BURST; w++) begin
        if (!dep_word[w]) continue;
        model[k].value[(int'(dep_pos)+w)*8+:8] = dep_check[w];
        model[k].known[int'(dep_pos)+w] = 1'b1;
        model[k].dirty[int'(dep_pos)+w] = 1'b1;
        model[k].corrupt[int'(dep_pos)+w] = 1'b0;
      end
      if (dep_unpin) model[k].pins--;
      if (dep_unpin) writes_open--;
      if (model[k].pins < 0) fail($sformatf("entry %0d unpinned below zero", k));
    end
    // The cache takes a write-back from the scheduler's register a cycle after its choice, so
    // its mask holds the bytes deposited up to the cycle of the choice.
    if (pick.op != COL_NOP && pick.first && pick.op inside {COL_WR, COL_WRA} && pick.check) begin
      int k = int'(pick.cidx);
      if (dep_valid && dep_idx == pick.cidx) wb_pick_with_dep++;
      model[k].back = model[k].dirty;
      model[k].dirty = '0;
      model[k].flight = 1'b1;
      model[k].queued = 1'b0;
      devops[wb_op_index].mask = model[k].back;
      unacked[wb_ack_index].op.mask = model[k].back;
      wbs_since_reset++;
    end
    if (inval_valid) begin
      int k = int'(inval_idx);
      for (int b = int'(inval_pos); b < int'(inval_pos) + 8; b++) begin
        if (inval_keep[b]) continue;
        model[k].known[b]   = 1'b0;
        model[k].corrupt[b] = 1'b0;
      end
    end
    if (unpin_valid) begin
      model[int'(unpin_idx)].pins--;
      if (dep_valid && dep_unpin && dep_idx == unpin_idx) dep_unpin_pairs++;
      if (model[int'(unpin_idx)].pins < 0)
        fail($sformatf("entry %0d unpinned below zero", unpin_idx));
    end
    if (wb_ack_valid) begin
      model[int'(wb_ack_idx)].flight = 1'b0;
      model[int'(wb_ack_idx)].back   = '0;
    end
    if (wb_take) model[take_idx].queued = 1'b1;
  endfunction

  int wb_op_index;
  int wb_ack_index;

  // one burst on the pick port and its consequences in the queue and the pipeline
  function automatic void issue_burst(col_issue_t b);
    int i = int'(b.qidx);
    devop_t op;
    pick = b;
    q[i].phase = b.last ? BURST_DONE : BURST_DATA1;
    op = '{
        kind: OP_READ,
        due: longint'(cycle) + ALIGN_DELAY,
        burst: b,
        replay: 1'b0,
        data: '0,
        words: '0,
        poison: '0,
        mask: '0
    };
    case (b.op)
      COL_RD, COL_RDA: devops.push_back(op);
      COL_WR, COL_WRA: begin
        if (b.check) begin
          op.kind = OP_WB;
          op.mask = model[int'(b.cidx)].dirty;
          launches.push_back('{due: longint'(cycle) + 1, idx: int'(b.cidx)});
        end else begin
          op.kind = OP_WRITE;
          for (int w = 0; w < WORDS_PER_BURST; w++) begin
            int word = 4 * int'(b.half) + w;
            logic [7:0] strobes = q[i].strobe[word*8+:8];
            if (strobes != '0 && strobes != 8'hFF)
              fail($sformatf("data write burst with a partly strobed word %0d", word));
            op.words[w]  = strobes == 8'hFF;
            op.poison[w] = q[i].poison[word];
          end
          op.data = q[i].wdata[int'(b.half)*BURST_W+:BURST_W];
        end
        devops.push_back(op);
        unacked.push_back(
            '{due: longint'(cycle) + ALIGN_DELAY + 1 + longint'($urandom_range(ack_max, ack_min)),
            op: op});
        wb_op_index  = devops.size() - 1;
        wb_ack_index = unacked.size() - 1;
      end
      default: ;
    endcase
    if (b.last) begin
      if (q[i].etype == ENTRY_CHECK_WB || q[i].fwd || q[i].write)
        q[i].wait_cycles = $urandom_range(linger_max);
    end
  endfunction

  // checks of a new pick against the model before it takes effect
  function automatic void check_pick(int i, col_issue_t b);
    int k = int'(b.cidx);
    int group = burst_group(b);
    if (b.op == COL_FWD) return;
    if (q[i].etype == ENTRY_CHECK_WB) begin
      if (!model[k].valid || model[k].bank != q[i].bank || model[k].row != q[i].row ||
          model[k].group != group)
        fail($sformatf("write-back pick of entry %0d, which does not hold its group", k));
      else if (!model[k].queued || model[k].flight)
        fail($sformatf("write-back pick of entry %0d, which has no queued write-back", k));
      return;
    end
    if (b.alloc) begin
      if (!can_take(k))
        fail($sformatf(
             "pick allocates entry %0d, which is busy (pins %0d dirty %h fills %0d)",
             k,
             model[k].pins,
             model[k].dirty,
             fill_skip[k].size()
             ));
      if (find_entry(q[i].bank, q[i].row, group) >= 0)
        fail($sformatf(
             "pick allocates entry %0d for a group held in entry %0d",
             k,
             find_entry(
                 q[i].bank, q[i].row, group
             )
             ));
    end else if (!model[k].valid || model[k].bank != q[i].bank || model[k].row != q[i].row ||
                 model[k].group != group) begin
      fail($sformatf("pick hits entry %0d, which does not hold its group", k));
    end else if (b.check) begin
      fills_on_hit++;
    end
    if (b.alloc) begin
      int gid = -1;
      for (int g = 0; g < GID_COUNT; g++) begin
        if (gid_bank(g) == q[i].bank && gid_row(g) == q[i].row && gid_group(g) == group) gid = g;
      end
      if (gid >= 0 && !gid_used[gid]) begin
        gid_used[gid] = 1'b1;
        gids_cached++;
      end
    end
  endfunction

  function automatic void build_bursts(int i);
    col_issue_t base;
    col_issue_t b;
    int group = q[i].slot / 4;
    base = '0;
    base.bank = MAX_BANK_W'(q[i].bank);
    base.row = MAX_ROW_W'(q[i].row);
    base.qidx = QIDX_W'(i);
    base.rob_idx = ROB_IDX_W'(i);
    base.wdb_idx = WDB_IDX_W'(i);
    base.alloc = !cbc_hit[i];
    base.retry = q[i].retried;
    base.etype = q[i].etype;
    base.cidx = cbc_idx[i];
    if (q[i].fwd) begin
      b = base;
      b.op = COL_FWD;
      b.col = COL_W'(2 * q[i].slot);
      b.first = 1'b1;
      bursts.push_back(b);
      b.col   = COL_W'(2 * q[i].slot + 1);
      b.first = 1'b0;
      b.half  = 1'b1;
      b.last  = 1'b1;
      bursts.push_back(b);
      fwd_picks++;
    end else if (q[i].etype == ENTRY_CHECK_WB) begin
      b = base;
      b.op = COL_WR;
      b.col = COL_W'(CHECK_COL_BASE + group);
      b.check = 1'b1;
      b.first = 1'b1;
      b.last = 1'b1;
      bursts.push_back(b);
    end else if (read_direction(i)) begin
      if (cbc_fill[i]) begin
        b = base;
        b.op = COL_RD;
        b.col = COL_W'(CHECK_COL_BASE + group);
        b.check = 1'b1;
        bursts.push_back(b);
      end
      b = base;
      b.op = COL_RD;
      b.col = COL_W'(2 * q[i].slot);
      bursts.push_back(b);
      b.op   = q[i].etype == ENTRY_READ && $urandom_range(1) == 1 ? COL_RDA : COL_RD;
      b.col  = COL_W'(2 * q[i].slot + 1);
      b.half = 1'b1;
      b.last = 1'b1;
      bursts.push_back(b);
      bursts[0].first = 1'b1;
      q[i].busy = 1'b1;
      q[i].cidx = int'(cbc_idx[i]);
    end else begin
      b = base;
      b.op = COL_WR;
      b.col = COL_W'(2 * q[i].slot);
      b.first = 1'b1;
      bursts.push_back(b);
      b.op = $urandom_range(1) == 1 ? COL_WRA : COL_WR;
      b.col = COL_W'(2 * q[i].slot + 1);
      b.first = 1'b0;
      b.half = 1'b1;
      b.last = 1'b1;
      bursts.push_back(b);
      q[i].cidx = int'(cbc_idx[i]);
    end
  endfunction

  // scheduler stand-in, one entry pick every two cycles at most
  function automatic void schedule();
    int candidates [$];
    int write_backs[$];
    int i;
    if (bursts.size() > 0) begin
      issue_burst(bursts.pop_front());
      return;
    end
    if (replaying || longint'(cycle) < next_pick || $urandom_range(99) >= pick_pct) return;
    for (int j = 0; j < NUM_ENTRIES; j++) begin
      if (!q[j].valid || !prev_valid[j] || q[j].hold || q[j].busy) continue;
      if (q[j].phase != BURST_DATA0 || prev_entries[j] != to_txq(j)) continue;
      if (cbc_block[j] !== 1'b0 || cbc_hit[j] === 1'bx || ^cbc_idx[j] === 1'bx) continue;
      if (read_direction(j) && !q[j].fwd && cbc_fill[j] === 1'bx) continue;
      if (q[j].etype == ENTRY_CHECK_WB && !cbc_hit[j]) continue;

      // write-backs held as by the write watermarks, until a read or write waits for an entry
      if (q[j].etype == ENTRY_CHECK_WB && wb_lazy && cbc_stall !== 1'b1 && host_live() > 0)
        continue;
      if (line_blocked(j)) continue;
      candidates.push_back(j);
      if (q[j].etype == ENTRY_CHECK_WB) write_backs.push_back(j);
    end
    if (candidates.size() == 0) return;
    if (write_backs.size() > 0 && (cbc_stall === 1'b1 || $urandom_range(1) == 1))
      i = write_backs[$urandom_range(write_backs.size()-1)];
    else i = candidates[$urandom_range(candidates.size()-1)];
    build_bursts(i);
    check_pick(i, bursts[0]);
    next_pick = longint'(cycle) + (bursts.size() > 2 ? bursts.size() : 2);
    issue_burst(bursts.pop_front());
  endfunction

  // alignment stage: device reads and writes, deposits and write-back data
  function automatic void process_devops();
    while (devops.size() > 0 && devops[0].due <= longint'(cycle)) begin
      devop_t op = devops.pop_front();
      col_issue_t b = op.burst;
      int slot = b.check ? 4 * burst_group(b) : int'(b.col[5:1]);
      int line_id = line_key(int'(b.bank), int'(b.row), slot);
      int group_id = group_key(int'(b.bank), int'(b.row), burst_group(b));
      case (op.kind)
        OP_READ: begin
          ret_t   r;
          longint due = longint'(cycle) + longint'($urandom_range(rl_max, rl_min));
          if (due <= last_return) due = last_return + 1;
          last_return = due;
          r.due = due;
          r.burst = b;
          r.data = b.check ? dev_check[group_id] : dev_data[line_id][int'(b.half)*BURST_W+:BURST_W];
          returns.push_back(r);
        end
        OP_WRITE: begin
          logic [LINE_W-1:0] line = dev_data[line_id];
          logic [WORDS_PER_LINE*CHECK_W-1:0] checks = want_check[line_id];
          dep_valid = 1'b1;
          dep_idx   = b.cidx;
          dep_pos   = 5'(8 * (slot % 4) + 4 * int'(b.half));
          dep_word  = op.words;
          dep_unpin = b.last && !op.replay;
          for (int w = 0; w < WORDS_PER_BURST; w++) begin
            int word = 4 * int'(b.half) + w;
            logic [CHECK_W-1:0] check = encode(
                op.data[w*64+:64]
            ) ^ (op.poison[w] ? CHECK_POISON : '0);
            dep_check[w] = op.words[w] ? check : CHECK_W'($urandom());
            if (!op.words[w]) continue;
            line[word*64+:64] = op.data[w*64+:64];
            checks[word*8+:8] = check;
          end
          dev_data[line_id]   = line;
          want_check[line_id] = checks;
          if (op.replay) data_replays++;
        end
        OP_WB: begin
          logic [BURST_W-1:0] burst = dev_check[group_id];
          if (!launch_seen) fail("write-back data stage without its launch");
          if (wb_rd_ben !== op.mask) begin
            fail($sformatf(
                 "write-back of entry %0d: byte enables %h, model mask %h",
                 b.cidx,
                 wb_rd_ben,
                 op.mask
                 ));
          end else begin
            for (int p = 0; p < BURST_BYTES; p++) begin
              if (!op.mask[p]) continue;
              if (wb_rd_data[p*8+:8] !== launch_pre[p*8+:8] &&
                  wb_rd_data[p*8+:8] !== launch_post[p*8+:8])
                fail($sformatf(
                     "write-back of entry %0d byte %0d: %h, model %h",
                     b.cidx,
                     p,
                     wb_rd_data[p*8+:8],
                     launch_pre[p*8+:8]
                     ));
            end
          end
          for (int p = 0; p < BURST_BYTES; p++) if (op.mask[p]) burst[p*8+:8] = wb_rd_data[p*8+:8];
          dev_check[group_id] = burst;
          launch_seen = 1'b0;
          if (op.replay) wb_replays++;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void process_launches();
    if (launches.size() > 0 && launches[0].due <= longint'(cycle)) begin
      launch_t l = launches.pop_front();
      wb_rd_en = 1'b1;
      wb_rd_idx = CBC_IDX_W'(l.idx);
      launch_pre = model[l.idx].value;
      launch_seen = 1'b1;
    end
  endfunction

  // read return: a check burst fills, a data burst looks up its check bytes
  function automatic void process_returns();
    ret_t r;
    int   i;
    fill_flip = '0;
    look_used = 1'b0;
    if (returns.size() == 0 || returns[0].due > longint'(cycle)) return;
    r = returns.pop_front();
    i = int'(r.burst.qidx);
    if (!q[i].valid || !q[i].busy) begin
      fail($sformatf("read return for queue entry %0d, which is not reading", i));
      return;
    end
    if (r.burst.check) begin
      int k = int'(r.burst.cidx);
      fill_valid = 1'b1;
      fill_idx   = r.burst.cidx;
      fill_data  = r.data;
      if (fill_skip[k].size() == 0) begin
        fail($sformatf("fill returns to entry %0d, which has no fill pending", k));
        fill_skip[k].push_back('0);
      end
      if (q[i].inject == 3 && !q[i].retried) begin
        int p = 8 * (q[i].slot % 4) + $urandom_range(7);
        if (!model[k].known[p] && !fill_skip[k][0][p]) begin
          fill_data[p*8+:8] ^= 8'h24;
          fill_flip[p] = 1'b1;
        end
      end
      if (dep_valid && dep_idx == fill_idx) dep_fill_same++;
    end else begin
      logic [BURST_W-1:0] data = r.data;
      if (!q[i].retried && r.burst.half == 1'b0 && q[i].inject inside {1, 2}) begin
        int w = $urandom_range(3);
        int bit_a = $urandom_range(63);
        logic [CHECK_W-1:0] stored = want_check[line_key(q[i].bank, q[i].row, q[i].slot)][w*8+:8];

        // a flip in a poisoned word can alias a correctable syndrome, so leave those alone
        if (stored !== (encode(data[w*64+:64]) ^ CHECK_POISON)) begin
          data[w*64+bit_a] ^= 1'b1;
          if (q[i].inject == 1) data[w*64+(bit_a+17)%64] ^= 1'b1;
        end
      end
      look_idx = r.burst.cidx;
      look_pos = 5'(8 * (q[i].slot % 4) + 4 * int'(r.burst.half));
      look_used = 1'b1;
      look_q = i;
      look_half = int'(r.burst.half);
      q[i].rdata[look_half*BURST_W+:BURST_W] = data;
      q[i].expect_data[look_half*BURST_W+:BURST_W] = r.data;
      if (r.burst.last) line_ends.push_back('{due: longint'(cycle) + 2, qidx: i});
    end
  endfunction

  // the data look, sampled after the combinational output settles
  function automatic void check_look();
    int i = look_q;
    int k = int'(look_idx);
    int line_id = line_key(q[i].bank, q[i].row, q[i].slot);
    decodes++;
    if (!model[k].valid || model[k].bank != q[i].bank || model[k].row != q[i].row ||
        model[k].group != q[i].slot / 4)
      fail($sformatf(
           "decode of queue entry %0d looks at entry %0d, which does not hold its group", i, k));
    for (int w = 0; w < WORDS_PER_BURST; w++) begin
      int p = int'(look_pos) + w;
      int word = 4 * look_half + w;
      logic [CHECK_W-1:0] value = model[k].value[p*8+:8];
      q[i].rcheck[word*8+:8] = $isunknown(look_check[w]) ? value : look_check[w];
      q[i].rcorrupt[word] = model[k].corrupt[p];
      if (!model[k].known[p]) begin
        fail($sformatf(
             "decode of bank %0d row %0d slot %0d word %0d with check byte %0d of entry %0d not valid (look_check_o %h, newest %h)",
             q[i].bank,
             q[i].row,
             q[i].slot,
             word,
             p,
             k,
             look_check[w],
             want_check[line_id][word*8+:8]
             ));
        continue;
      end
      if (look_check[w] !== value)
        fail($sformatf(
             "decode of bank %0d row %0d slot %0d word %0d: look_check_o %h, model %h (entry %0d byte %0d)",
             q[i].bank,
             q[i].row,
             q[i].slot,
             word,
             look_check[w],
             value,
             k,
             p
             ));
      if (!model[k].corrupt[p] && value !== want_check[line_id][word*8+:8])
        fail($sformatf(
             "decode of bank %0d row %0d slot %0d word %0d: check byte %h is not that of the newest data (%h)",
             q[i].bank,
             q[i].row,
             q[i].slot,
             word,
             value,
             want_check[line_id][word*8+:8]
             ));
    end
  endfunction

  function automatic void check_probe();
    int k = int'(look_idx);
    probes++;
    if (!model[k].valid) return;
    for (int w = 0; w < WORDS_PER_BURST; w++) begin
      int p = int'(look_pos) + w;
      if (model[k].known[p] && look_check[w] !== model[k].value[p*8+:8])
        fail($sformatf(
             "entry %0d byte %0d holds %h, model %h (dirty %b)",
             k,
             p,
             look_check[w],
             model[k].value[p*8+:8],
             model[k].dirty[p]
             ));
    end
  endfunction

  // end of a line: retry, final read or merge
  function automatic void process_line_ends();
    int i;
    logic [WORDS_PER_LINE-1:0] ue = '0;
    logic [WORDS_PER_LINE-1:0] ce = '0;
    logic [LINE_W-1:0] fixed;
    if (line_ends.size() == 0 || line_ends[0].due > longint'(cycle)) return;
    i = line_ends[0].qidx;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      word_result_t result = decode(q[i].rdata[w*64+:64], q[i].rcheck[w*8+:8]);
      ue[w] = result.ue;
      ce[w] = result.ce;
      fixed[w*64+:64] = result.data;
    end
    if (ue != '0 && !q[i].retried) begin
      int k = q[i].cidx;
      if ((dep_valid && int'(dep_idx) == k) || (fill_valid && int'(fill_idx) == k)) return;
      void'(line_ends.pop_front());
      inval_valid = 1'b1;
      inval_idx = CBC_IDX_W'(k);
      inval_pos = 5'(8 * (q[i].slot % 4));
      unpin_valid = 1'b1;
      unpin_idx = CBC_IDX_W'(k);
      q[i].retried = 1'b1;
      q[i].again = 1'b1;
      q[i].wait_cycles = 1;
      retries++;
      return;
    end
    void'(line_ends.pop_front());
    corrected += $countones(ce);
    unpin_valid = 1'b1;
    unpin_idx   = CBC_IDX_W'(q[i].cidx);
    begin
      int line_id = line_key(q[i].bank, q[i].row, q[i].slot);
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        logic [WORD_W-1:0] good = q[i].expect_data[w*64+:64];
        if (ue[w]) begin
          if (q[i].rcorrupt[w] || want_check[line_id][w*8+:8] !== (encode(good) ^ CHECK_POISON))
            fail($sformatf(
                 "bank %0d row %0d slot %0d word %0d stays uncorrectable on the second read",
                 q[i].bank,
                 q[i].row,
                 q[i].slot,
                 w
                 ));
          else poisoned_reads++;
        end else if (fixed[w*64+:64] !== good) begin
          fail($sformatf(
               "bank %0d row %0d slot %0d word %0d decoded to %h, device holds %h",
               q[i].bank,
               q[i].row,
               q[i].slot,
               w,
               fixed[w*64+:64],
               good
               ));
        end
      end
    end
    if (q[i].etype == ENTRY_READ || (q[i].etype == ENTRY_SCRUB && ce == '0)) begin
      retire(i);
      return;
    end
    if (q[i].etype == ENTRY_SCRUB) scrub_fixed++;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      logic [7:0] strobes = q[i].strobe[w*8+:8];
      for (int b = 0; b < 8; b++) begin
        if (!strobes[b]) q[i].wdata[(w*8+b)*8+:8] = fixed[(w*8+b)*8+:8];
      end
      q[i].poison[w] = ue[w] && strobes != 8'hFF;
    end
    q[i].strobe = '1;
    q[i].rmw = RMW_MERGE;
    q[i].wait_cycles = 1 + $urandom_range(5);
  endfunction

  // acknowledgements in issue order, and parity replays of what is not acknowledged
  function automatic void process_acks();
    if (replaying) begin
      if (longint'(cycle) > replay_end) replaying = 1'b0;
      return;
    end
    if (unacked.size() > 0 && unacked[0].due <= longint'(cycle)) begin
      unacked_t u = unacked.pop_front();
      if (u.op.kind == OP_WB) begin
        wb_ack_valid = 1'b1;
        wb_ack_idx   = u.op.burst.cidx;
        wb_acks++;
        last_progress = longint'(cycle);
      end
      return;
    end
    if (unacked.size() > 0 && returns.size() == 0 && devops.size() == 0 &&
        launches.size() == 0 && bursts.size() == 0 && $urandom_range(
            999
        ) < replay_pct) begin
      longint start = longint'(cycle);
      replaying = 1'b1;
      foreach (unacked[n]) begin
        devop_t op = unacked[n].op;
        op.replay = 1'b1;
        op.due = start + ALIGN_DELAY + n;
        if (op.kind == OP_WB) launches.push_back('{due: op.due - 1, idx: int'(op.burst.cidx)});
        devops.push_back(op);
      end
      replay_end = start + ALIGN_DELAY + unacked.size() + 1;
      foreach (unacked[n]) begin
        longint due = start + ALIGN_DELAY + unacked.size() + 1 + longint'($urandom_range(
            ack_max, ack_min
        ));
        if (unacked[n].due < due) unacked[n].due = due;
        if (n > 0 && unacked[n].due < unacked[n-1].due) unacked[n].due = unacked[n-1].due;
      end
    end
  endfunction

  function automatic void advance_queue();
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!q[i].valid) continue;
      if (q[i].rmw == RMW_MERGE) begin
        if (q[i].wait_cycles > 0) q[i].wait_cycles--;
        else begin
          q[i].rmw   = RMW_WRITE;
          q[i].write = 1'b1;
          q[i].phase = BURST_DATA0;
          q[i].busy  = 1'b0;
        end
      end else if (q[i].again) begin
        // the queue shows the retry one cycle after the line end, as its register does
        if (q[i].wait_cycles > 0) q[i].wait_cycles--;
        else begin
          q[i].phase = BURST_DATA0;
          q[i].busy  = 1'b0;
          q[i].again = 1'b0;
        end
      end else if (q[i].phase == BURST_DONE && !q[i].busy) begin
        if (q[i].wait_cycles > 0) q[i].wait_cycles--;
        else retire(i);
      end
    end
  endfunction

  // As in the queue, a new entry is shown a cycle after its insert, which the cache sees
  // on one port for host entries and one for internal ones. A slot reused in the cycle it
  // was freed is shown empty for that cycle.
  function automatic void drive_queue();
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      int port = i < QUEUE_DEPTH ? 0 : 1;
      bit shown = q[i].valid && announced[i] && announced_order[i] == q[i].order;
      cbc_valid[i]   = shown;
      cbc_entries[i] = shown ? to_txq(i) : 'x;
      if (!shown) announced[i] = 1'b0;
      if (q[i].valid && !shown && !ins_valid[port]) begin
        ins_valid[port]    = 1'b1;
        ins_idx[port]      = QIDX_W'(i);
        ins_bank[port]     = MAX_BANK_W'(q[i].bank);
        ins_row[port]      = MAX_ROW_W'(q[i].row);
        ins_slot[port]     = SLOT_W'(q[i].slot);
        announced[i]       = 1'b1;
        announced_order[i] = q[i].order;
        q[i].ins_cycle     = longint'(cycle) + 1;
      end
    end
  endfunction

  // write-back requests from the cache
  function automatic int check_wb_request();
    int k;
    bit waiting_now = 1'b0;
    int waiting_old = -1;
    if (wb_valid === 1'bx) fail("wb_valid_o is unknown");
    if (wb_valid !== 1'b1) begin
      wb_seen = 1'b0;
      return -1;
    end
    k = find_entry(int'(wb_req.bank), int'(wb_req.row), int'(wb_req.slot[4:2]));
    note($sformatf("wb request e%0d ready %b", k, wb_ready));
    if (wb_req.etype != ENTRY_CHECK_WB || wb_req.slot[1:0] != 2'b00 || wb_req.wdb_idx != '0)
      fail($sformatf(
           "write-back request fields: etype %0d slot %0d wdb %0d",
           wb_req.etype,
           wb_req.slot,
           wb_req.wdb_idx
           ));
    if (k < 0) begin
      fail($sformatf(
           "write-back request for bank %0d row %0d group %0d, which is not cached",
           wb_req.bank,
           wb_req.row,
           wb_req.slot[4:2]
           ));
      return -1;
    end
    if (model[k].dirty == '0 || model[k].queued || model[k].flight) begin
      fail($sformatf(
           "write-back request for entry %0d (dirty %h queued %b in flight %b)",
           k,
           model[k].dirty,
           model[k].queued,
           model[k].flight
           ));
      return -1;
    end
    if (wb_seen && wb_seen_req == wb_req) begin
      if (wb_ready === 1'b1) wb_seen = 1'b0;
      return wb_ready === 1'b1 ? k : -1;
    end
    wb_seen = wb_ready !== 1'b1;
    wb_seen_req = wb_req;
    for (int lower = 0; lower < k; lower++) begin
      if (due_age[lower] >= 3 && entry_due(lower))
        fail($sformatf(
             "write-back request for entry %0d while entry %0d is due since %0d cycles",
             k,
             lower,
             due_age[lower]
             ));
    end

    // a new request may lag the queue by a cycle or two, so only a write waiting since
    // three cycles and no stall in that time make it wrong
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!cbc_valid[i] || !waiting_write(
              cbc_entries[i], model[k].bank, model[k].row, model[k].group
          ))
        continue;
      waiting_now = 1'b1;
      if (q[i].ins_cycle + 3 <= longint'(cycle) && waiting_old < 0) waiting_old = i;
    end
    if (waiting_old >= 0 && cbc_stall !== 1'b1 && stall_history == '0)
      fail($sformatf(
           "write-back of entry %0d queued while queue entry %0d (%s, phase %s) writes to its group since cycle %0d, no stall",
           k,
           waiting_old,
           q[waiting_old].etype.name(),
           q[waiting_old].phase.name(),
           q[waiting_old].ins_cycle
           ));
    if (waiting_now) wb_stall_takes++;
    if (wb_ready !== 1'b1) return -1;
    return k;
  endfunction

  // a dirty entry with no write of its group waiting, or any dirty entry under stall,
  // must be requested within a few cycles
  function automatic bit entry_due(int k);
    bit waiting = 1'b0;
    if (!model[k].valid || model[k].dirty == '0 || model[k].queued || model[k].flight) return 0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (cbc_valid[i] && waiting_write(
              cbc_entries[i], model[k].bank, model[k].row, model[k].group
          ))
        waiting = 1'b1;
    end
    return !waiting || cbc_stall === 1'b1;
  endfunction

  function automatic void check_wb_due();
    int due = -1;
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      due_age[k] = entry_due(k) ? due_age[k] + 1 : 0;
      if (due < 0 && due_age[k] > 0) due = k;
    end
    if (due < 0 || wb_valid === 1'b1) begin
      wb_late = 0;
      return;
    end
    wb_late++;
    if (wb_late == 8)
      fail($sformatf(
           "entry %0d dirty (%h) for %0d cycles without a write-back request (stall %b)",
           due,
           model[due].dirty,
           wb_late,
           cbc_stall
           ));
  endfunction

  function automatic void insert_write_back(int k);
    for (int i = QUEUE_DEPTH; i < NUM_ENTRIES; i++) begin
      if (q[i].valid) continue;
      blank_entry(i);
      q[i].valid = 1'b1;
      q[i].etype = ENTRY_CHECK_WB;
      q[i].write = 1'b1;
      q[i].phase = BURST_DATA0;
      q[i].rmw   = RMW_NONE;
      q[i].bank  = model[k].bank;
      q[i].row   = model[k].row;
      q[i].slot  = 4 * model[k].group;
      q[i].order = order_count++;
      return;
    end
    fail("write-back taken without a free internal entry");
  endfunction

  function automatic bit internal_free();
    for (int i = QUEUE_DEPTH; i < NUM_ENTRIES; i++) if (!q[i].valid) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_cycle();
    int take_idx;
    cycle++;
    if (reset_left > 0) begin
      rst_n = 1'b0;
      idle_drive();
      clear_all();
      flush_req = 1'b0;
      stats_clear_req = 1'b0;
      reset_left--;
      return;
    end
    if (!rst_n) begin
      rst_n = 1'b1;
      idle_drive();
      return;
    end
    compare_lookup();
    compare_flush();
    idle_drive();
    if (flush_req) begin
      flush = 1'b1;
      flush_req = 1'b0;
      flushes++;
    end
    if (stats_clear_req) begin
      stats_clear = 1'b1;
      stats_clear_req = 1'b0;
      stats_clears++;
      hits_since_reset = 0;
      misses_since_reset = 0;
      fills_since_reset = 0;
      wbs_since_reset = 0;
    end
    process_devops();
    process_launches();
    process_returns();
    process_line_ends();
    process_acks();
    schedule();
    advance_queue();
    drive_queue();
    wb_ready = internal_free() && $urandom_range(99) < wb_ready_pct;
    if (!look_used) begin
      probe_idx = (probe_idx + 1) % CBC_ENTRIES;
      look_idx  = CBC_IDX_W'(probe_idx);
      look_pos  = 5'(4 * $urandom_range(7));
    end
    #0.1;
    if (look_used) check_look();
    else check_probe();
    take_idx = check_wb_request();
    check_wb_due();
    predict_flush();
    compute_expected();
    apply_updates(take_idx >= 0, take_idx);
    if (take_idx >= 0) insert_write_back(take_idx);
    if (wb_rd_en) launch_post = model[int'(wb_rd_idx)].value;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      prev_valid[i]   = cbc_valid[i];
      prev_entries[i] = cbc_entries[i];
    end
    stall_history = {stall_history[0], cbc_stall === 1'b1};
    if (queue_live() == 0) last_progress = longint'(cycle);
    if (longint'(cycle) - last_progress > STALL_LIMIT)
      $fatal(
          1,
          "FAIL tb_cbc: no progress for %0d cycles with %0d queue entries",
          STALL_LIMIT,
          queue_live()
      );
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_cbc: watchdog at %0d cycles", cycle);
  endtask

  always @(negedge clk) if (running) run_cycle();

  // lookup outputs never go unknown out of reset
  property known_outputs;
    @(posedge clk) disable iff (!rst_n || !running || reset_left > 0) !$isunknown(
        {cbc_hit, cbc_block, cbc_stall, wb_valid}
    );
  endproperty

  assert property (known_outputs)
  else fail("lookup or write-back outputs unknown");

  // request generation

  int span[$];
  int next_fresh;

  // a group that no cache entry holds now
  function automatic int fresh_gid();
    int gid;
    do begin
      gid = next_fresh;
      next_fresh = (next_fresh + 1) % GID_COUNT;
    end while (find_entry(
        gid_bank(gid), gid_row(gid), gid_group(gid)
    ) >= 0);
    return gid;
  endfunction

  function automatic void set_span(int size);
    int all[$];
    span.delete();
    for (int g = 0; g < GID_COUNT; g++) all.push_back(g);
    all.shuffle();
    for (int n = 0; n < size && n < GID_COUNT; n++) span.push_back(all[n]);
  endfunction

  // one scrub entry at a time, and only with a second internal entry free
  function automatic int free_scrub();
    int free = -1;
    int count = 0;
    for (int i = QUEUE_DEPTH; i < NUM_ENTRIES; i++) begin
      if (q[i].valid && q[i].etype == ENTRY_SCRUB) return -1;
      if (!q[i].valid) begin
        count++;
        free = i;
      end
    end
    return count >= 2 ? free : -1;
  endfunction

  function automatic int free_host();
    for (int i = 0; i < QUEUE_DEPTH; i++) if (!q[i].valid) return i;
    return -1;
  endfunction

  typedef enum int unsigned {
    REQ_READ,
    REQ_WRITE,
    REQ_RMW,
    REQ_FWD,
    REQ_SCRUB
  } req_kind_e;

  function automatic int add_request(req_kind_e kind, int gid, int line,
                                     logic [LINE_BYTES-1:0] strobe, bit hold);
    int i = kind == REQ_SCRUB ? free_scrub() : free_host();
    if (i < 0) return -1;
    blank_entry(i);
    q[i].valid = 1'b1;
    q[i].bank = gid_bank(gid);
    q[i].row = gid_row(gid);
    q[i].slot = 4 * gid_group(gid) + line;
    q[i].order = order_count++;
    q[i].phase = BURST_DATA0;
    q[i].rmw = RMW_NONE;
    q[i].hold = hold;
    q[i].strobe = strobe;
    for (int w = 0; w < LINE_W / 32; w++) q[i].wdata[w*32+:32] = $urandom();
    case (kind)
      REQ_READ, REQ_FWD: begin
        q[i].etype = ENTRY_READ;
        q[i].fwd = kind == REQ_FWD;
        q[i].strobe = '0;
        if ($urandom_range(99) < inject_pct) q[i].inject = 1 + $urandom_range(2);
      end
      REQ_WRITE: begin
        q[i].etype = ENTRY_WRITE;
        q[i].write = 1'b1;
        q[i].full  = strobe == '1;
        for (int w = 0; w < WORDS_PER_LINE; w++)
        q[i].poison[w] = strobe[w*8+:8] == 8'hFF && $urandom_range(99) < poison_pct;
      end
      REQ_SCRUB: begin
        q[i].etype = ENTRY_SCRUB;
        q[i].rmw = RMW_READ;
        q[i].strobe = '0;
        if ($urandom_range(99) < inject_pct) q[i].inject = $urandom_range(3) == 0 ? 1 : 2;
      end
      REQ_RMW: begin
        q[i].etype = ENTRY_RMW;
        q[i].rmw   = RMW_READ;
        if ($urandom_range(99) < inject_pct) q[i].inject = 1 + $urandom_range(2);
      end
      default: ;
    endcase
    return i;
  endfunction

  function automatic logic [LINE_BYTES-1:0] word_strobes(logic [WORDS_PER_LINE-1:0] words);
    logic [LINE_BYTES-1:0] strobe;
    for (int w = 0; w < WORDS_PER_LINE; w++) strobe[w*8+:8] = {8{words[w]}};
    return strobe;
  endfunction

  function automatic logic [LINE_BYTES-1:0] partial_strobes();
    logic [LINE_BYTES-1:0] strobe;
    int w = $urandom_range(7);
    for (int n = 0; n < LINE_BYTES / 32; n++) strobe[n*32+:32] = $urandom();
    strobe[w*8+:8] = 8'(1 << $urandom_range(7));
    return strobe;
  endfunction

  function automatic int random_request(int gid);
    int roll = $urandom_range(99);
    int line = $urandom_range(3);
    if (roll < read_pct) return add_request(REQ_READ, gid, line, '0, 1'b0);
    roll -= read_pct;
    if (roll < write_pct) begin
      logic [WORDS_PER_LINE-1:0] words;
      int shape = $urandom_range(9);
      words = shape < 4 ? '1 : shape == 9 ? '0 : 8'($urandom());
      return add_request(REQ_WRITE, gid, line, word_strobes(words), 1'b0);
    end
    roll -= write_pct;
    if (roll < rmw_pct) return add_request(REQ_RMW, gid, line, partial_strobes(), 1'b0);
    roll -= rmw_pct;

    // a scrub that finds its internal entries taken gives way to a host read
    if (roll < scrub_pct && free_scrub() >= 0) return add_request(REQ_SCRUB, gid, line, '0, 1'b0);
    if (roll < scrub_pct) return add_request(REQ_READ, gid, line, '0, 1'b0);
    return add_request(REQ_FWD, gid, line, '0, 1'b0);
  endfunction

  task automatic run_random(int requests, int insert_pct);
    int left = requests;
    while (left > 0) begin
      @(posedge clk);
      if (reset_left > 0 || !rst_n) continue;
      if (host_live() < max_live && $urandom_range(99) < insert_pct) begin
        if (random_request(span[$urandom_range(span.size()-1)]) >= 0) left--;
      end
    end
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      if (queue_live() == 0 && bursts.size() == 0 && devops.size() == 0 && returns.size() == 0 &&
          line_ends.size() == 0 && launches.size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  function automatic bit cache_clean();
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      if (model[k].valid && (model[k].dirty != '0 || model[k].queued || model[k].flight)) return 0;
    end
    return unacked.size() == 0;
  endfunction

  // A flush need not wait for the acknowledgement of a write burst without words, as it
  // deposits nothing. Any other burst still unacknowledged would have left a dirty byte.
  function automatic bit flush_clean();
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      if (model[k].valid && (model[k].dirty != '0 || model[k].queued || model[k].flight)) return 0;
    end
    foreach (unacked[n]) begin
      if (unacked[n].op.kind == OP_WB || unacked[n].op.words != '0) return 0;
    end
    return 1;
  endfunction

  task automatic drain();
    int saved_ready = wb_ready_pct;
    int waited = 0;
    wb_ready_pct = 100;
    wait_idle();
    while (!cache_clean() || queue_live() != 0 || devops.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT)
        $fatal(1, "FAIL tb_cbc: dirty entries not written back after %0d cycles", waited);
    end
    wait_idle();
    wb_ready_pct = saved_ready;
  endtask

  task automatic reset_in_traffic(int cycles_low);
    int dirty = 0;
    int waited = 0;
    @(posedge clk);
    while ((queue_live() == 0 || returns.size() == 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    for (int k = 0; k < CBC_ENTRIES; k++) if (model[k].valid && model[k].dirty != '0) dirty++;
    $display("cbc: reset at cycle %0d with %0d queue entries, %0d returns and %0d dirty entries",
             cycle, queue_live(), returns.size(), dirty);
    if (queue_live() != 0 && returns.size() != 0) resets_in_traffic++;
    reset_left = cycles_low;
    while (reset_left > 0 || !rst_n) @(posedge clk);
    init_device(1'b0);
    @(posedge clk);
  endtask

  function automatic void default_knobs();
    pick_pct = 80;
    rl_min = 6;
    rl_max = 14;
    ack_min = 2;
    ack_max = 20;
    replay_pct = 10;
    wb_ready_pct = 80;
    inject_pct = 3;
    poison_pct = 2;
    linger_max = 3;
    read_pct = 45;
    write_pct = 28;
    rmw_pct = 18;
    scrub_pct = 4;
    max_live = 16;
    wb_lazy = 1'b0;
  endfunction

  // directed sequences

  // a write allocates without a fill, a read of another line of its group fills (MC-1),
  // and only the written word's check byte is deposited (DR-4)
  task automatic directed_write_alloc();
    int gid = fresh_gid();
    int earlier = fills_on_hit;
    void'(add_request(REQ_WRITE, gid, 0, word_strobes(8'b0000_0001), 1'b0));
    wait_idle();
    void'(add_request(REQ_READ, gid, 1, '0, 1'b0));
    wait_idle();
    void'(add_request(REQ_READ, gid, 0, '0, 1'b0));
    void'(add_request(REQ_WRITE, gid, 2, word_strobes(8'b1010_0000), 1'b0));
    wait_idle();
    void'(add_request(REQ_READ, gid, 2, '0, 1'b0));
    wait_idle();
    if (fills_on_hit == earlier) fail("directed write_alloc: no fill on a hit entry");
  endtask

  // a fill issued while a line is dirty returns after that line's write-back is acknowledged
  // and must keep the written-back bytes (MC-2)
  task automatic directed_fill_after_write_back();
    int gid = fresh_gid();
    int earlier = fill_skips_cleaned;
    int i;
    wb_ready_pct = 0;
    void'(add_request(REQ_WRITE, gid, 0, '1, 1'b0));
    wait_idle();
    rl_min = 60;
    rl_max = 60;
    ack_min = 2;
    ack_max = 4;
    replay_pct = 0;
    i = add_request(REQ_READ, gid, 1, '0, 1'b0);
    while (q[i].valid && !q[i].busy) @(posedge clk);
    wb_ready_pct = 100;
    wait_idle();
    default_knobs();
    void'(add_request(REQ_READ, gid, 0, '0, 1'b0));
    wait_idle();
    if (fill_skips_cleaned == earlier)
      fail("directed fill_after_write_back: no fill met a clean skipped byte");
  endtask

  // every entry dirty with a write of its group waiting, then a read of a seventeenth group
  // must force write-backs out under stall
  task automatic directed_stall_dirty();
    int held[$];
    int gids[$];
    int earlier = wb_stall_takes;
    int blocked = block_dirty;
    for (int n = 0; n < CBC_ENTRIES + 1; n++) gids.push_back(fresh_gid());
    for (int n = 0; n < CBC_ENTRIES; n++) begin
      // the queue takes one host line per cycle
      while (add_request(REQ_WRITE, gids[n], 0, '1, 1'b0) < 0) @(posedge clk);
      @(posedge clk);
      held.push_back(add_request(REQ_WRITE, gids[n], 1, '1, 1'b1));
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    void'(add_request(REQ_READ, gids[CBC_ENTRIES], 2, '0, 1'b0));
    repeat (300) @(posedge clk);
    foreach (held[n]) if (held[n] >= 0) q[held[n]].hold = 1'b0;
    wait_idle();
    if (wb_stall_takes == earlier) fail("directed stall_dirty: no write-back taken under stall");
    if (block_dirty == blocked) fail("directed stall_dirty: no block with every entry dirty");
  endtask

  // seventeen reads of distinct groups with a long read latency pin every entry
  task automatic directed_stall_pinned();
    int blocked = block_pinned;
    drain();
    rl_min   = 90;
    rl_max   = 90;
    pick_pct = 100;
    for (int n = 0; n < CBC_ENTRIES + 2; n++)
      void'(add_request(REQ_READ, fresh_gid(), 0, '0, 1'b0));
    wait_idle();
    default_knobs();
    if (block_pinned == blocked) fail("directed stall_pinned: no block with every entry pinned");
  endtask

  // uncorrectable first reads retry with the line's check bytes invalidated
  task automatic directed_retry();
    int earlier = retries;
    inject_pct = 100;
    scrub_pct  = 25;
    set_span(3);
    run_random(30, 40);
    wait_idle();
    for (int n = 0; n < 3; n++) begin
      int i = add_request(REQ_SCRUB, span[n], n, '0, 1'b0);
      if (i >= 0) q[i].inject = 2;
      wait_idle();
    end
    default_knobs();
    if (retries == earlier) fail("directed retry: no retry");
  endtask

  // A fill for a line never read, then retries of three lines that were dirty when that
  // fill was chosen and have been written back since. The first retry needs a fill of its
  // own, and the second fill covers the other two lines, so two fills are pending at most.
  task automatic directed_fill_chain();
    int gid = fresh_gid();
    int reads[3];
    int last;
    int k;
    int picks;
    drain();
    wb_ready_pct = 0;
    replay_pct   = 0;
    inject_pct   = 0;
    poison_pct   = 0;
    for (int line = 0; line < 3; line++) void'(add_request(REQ_WRITE, gid, line, '1, 1'b0));
    wait_idle();
    k = find_entry(gid_bank(gid), gid_row(gid), gid_group(gid));
    if (k < 0) begin
      fail("directed fill_chain: the written group is not cached");
      return;
    end
    picks = fill_picks[k];
    fill_pend_max = 0;
    rl_min = 80;
    rl_max = 80;
    ack_min = 2;
    ack_max = 3;
    pick_pct = 100;
    for (int line = 0; line < 3; line++) begin
      reads[line] = add_request(REQ_READ, gid, line, '0, 1'b0);
      q[reads[line]].inject = 1;
    end
    foreach (reads[n]) while (q[reads[n]].valid && !q[reads[n]].busy) @(posedge clk);
    repeat (20) @(posedge clk);
    last = add_request(REQ_READ, gid, 3, '0, 1'b0);
    while (q[last].valid && !q[last].busy) @(posedge clk);
    wb_ready_pct = 100;
    wait_idle();
    default_knobs();
    if (fill_picks[k] - picks != 2)
      fail($sformatf(
           "directed fill_chain: %0d fills on entry %0d, expected 2", fill_picks[k] - picks, k));
    if (fill_pend_max != 2)
      fail($sformatf("directed fill_chain: at most %0d fills pending, expected 2", fill_pend_max));
  endtask

  // parity replays of writes and write-backs that are not acknowledged yet
  task automatic directed_replay();
    int wb_earlier = wb_replays;
    int data_earlier = data_replays;
    set_span(6);
    read_pct = 0;
    write_pct = 70;
    rmw_pct = 0;
    replay_pct = 200;
    ack_min = 10;
    ack_max = 40;
    run_random(150, 60);
    wait_idle();
    default_knobs();
    if (wb_replays == wb_earlier) fail("directed replay: no write-back replayed");
    if (data_replays == data_earlier) fail("directed replay: no data burst replayed");
  endtask

  // a retry invalidates a line whose bytes a pending fill skips, because they were dirty
  // when that fill was issued and have been written back since, so the retry needs a
  // fill of its own
  task automatic directed_retry_skipped_fill();
    int gid = fresh_gid();
    int reader;
    int other;
    int earlier = uncovered_fills;
    drain();
    wb_ready_pct = 0;
    replay_pct   = 0;
    void'(add_request(REQ_WRITE, gid, 0, '1, 1'b0));
    wait_idle();
    rl_min = 40;
    rl_max = 40;
    ack_min = 2;
    ack_max = 3;
    reader = add_request(REQ_READ, gid, 0, '0, 1'b0);
    q[reader].inject = 1;
    while (q[reader].valid && !q[reader].busy) @(posedge clk);
    repeat (4) @(posedge clk);
    rl_min = 70;
    rl_max = 70;
    other = add_request(REQ_READ, gid, 1, '0, 1'b0);
    q[other].inject = 0;
    while (q[other].valid && !q[other].busy) @(posedge clk);
    wb_ready_pct = 100;
    wait_idle();
    default_knobs();
    if (uncovered_fills == earlier)
      fail("directed retry_skipped_fill: no read met bytes that a pending fill skips");
  endtask

  // Flushes under traffic and with the traffic stopped. The flush ends only once the queue
  // holds no write and the cache is clean, which the per-cycle model checks.
  task automatic directed_flush();
    int ends = flush_ends;
    set_span(8);
    write_pct = 50;
    read_pct  = 30;
    fork
      run_random(300, 8);
      forever begin
        repeat ($urandom_range(30, 120)) @(posedge clk);
        flush_req = 1'b1;
      end
    join_any
    disable fork;
    flush_req = 1'b1;
    @(posedge clk);
    @(posedge clk);
    while (exp_flush_busy) @(posedge clk);
    if (!flush_clean()) fail("directed flush: the cache holds dirty bytes after the flush");
    if (queue_live() != 0) begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (q[i].valid && q[i].etype inside {ENTRY_WRITE, ENTRY_RMW, ENTRY_SCRUB})
          fail($sformatf("directed flush: write in queue entry %0d after the flush", i));
      end
    end
    default_knobs();
    if (flush_ends == ends) fail("directed flush: no flush ended");
  endtask

  // counters stop at all ones; the test loads them close to it through the hierarchy
  task automatic check_saturation();
    cbc_stats_t near;
    near.hit_count  = 32'hFFFF_FFFE;
    near.miss_count = 32'hFFFF_FFFE;
    near.fill_count = 32'hFFFF_FFFE;
    near.wb_count   = 32'hFFFF_FFFE;
    @(negedge clk);
    force dut.stats_q = near;
    @(negedge clk);
    release dut.stats_q;
    running = 1'b1;
    set_span(GID_COUNT);
    read_pct  = 50;
    write_pct = 50;
    run_random(60, 80);
    drain();
    default_knobs();
    repeat (2) @(posedge clk);
    running = 1'b0;
    if (stats.hit_count !== '1 || stats.miss_count !== '1 || stats.fill_count !== '1 ||
        stats.wb_count !== '1)
      fail($sformatf("counters did not saturate: %h", stats));
    stats_clear_req = 1'b1;
    running = 1'b1;
    repeat (3) @(posedge clk);
    running = 1'b0;
    if (stats !== '0) fail($sformatf("counters not cleared: %h", stats));
  endtask

  initial begin
    string name;
    trace = $test$plusargs("trace");
    check_ecc_package();
    bank_choice = '{0, 1, NUM_BANKS / 2 + 1, NUM_BANKS - 1};
    row_choice  = '{0, 5, (1 << ROW_BITS) - 1};
    init_device(1'b1);
    default_knobs();
    idle_drive();
    next_fresh = $urandom_range(GID_COUNT - 1);
    reset_left = 4;
    running = 1'b1;
    while (reset_left > 0 || !rst_n) @(posedge clk);
    repeat (2) @(posedge clk);

    note("directed write_alloc");
    directed_write_alloc();
    note("directed fill_after_write_back");
    directed_fill_after_write_back();
    note("directed stall_dirty");
    directed_stall_dirty();
    note("directed stall_pinned");
    directed_stall_pinned();
    note("directed retry");
    directed_retry();
    note("directed retry_skipped_fill");
    directed_retry_skipped_fill();
    note("directed fill_chain");
    directed_fill_chain();
    note("directed replay");
    directed_replay();
    note("directed flush");
    directed_flush();
    stats_clear_req = 1'b1;

    // hot groups, many hits
    set_span(5);
    run_random(400, 60);

    // wide spread, long latencies and replays
    set_span(40);
    rl_min = 4;
    rl_max = 40;
    ack_max = 50;
    replay_pct = 30;
    max_live = 24;
    run_random(500, 70);
    default_knobs();

    // reset under traffic
    set_span(24);
    fork
      run_random(400, 70);
      begin
        repeat (200 + $urandom_range(400)) @(posedge clk);
        reset_in_traffic(3);
      end
    join
    wait_idle();

    // write-backs go out only under stall
    set_span(24);
    wb_lazy   = 1'b1;
    read_pct  = 40;
    write_pct = 40;
    max_live  = 24;
    run_random(400, 80);
    default_knobs();

    // few groups, uncorrectable reads and long latencies, so fills overlap
    set_span(3);
    inject_pct = 30;
    rl_min = 20;
    rl_max = 60;
    ack_max = 10;
    run_random(300, 60);
    default_knobs();

    // write-heavy, the whole working set
    set_span(GID_COUNT);
    read_pct  = 30;
    write_pct = 45;
    rmw_pct   = 20;
    max_live  = 28;
    run_random(600, 80);
    default_knobs();

    drain();
    repeat (10) @(posedge clk);

    // final state: no dirty byte lost
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      if (model[k].valid && (model[k].pins != 0 || fill_skip[k].size() != 0))
        fail($sformatf("entry %0d still pinned (%0d) or filling at the end", k, model[k].pins));
    end
    if (wb_valid !== 1'b0) fail("write-back requested with every entry clean");

    // every valid byte of the cache against the model, with the traffic stopped
    @(posedge clk);
    running = 1'b0;
    for (int k = 0; k < CBC_ENTRIES; k++) begin
      for (int pos = 0; pos < BURST_BYTES; pos += WORDS_PER_BURST) begin
        look_idx = CBC_IDX_W'(k);
        look_pos = 5'(pos);
        #0.1;
        check_probe();
      end
    end
    @(negedge clk);
    foreach (want_check[key]) begin
      automatic int group = (key & 31) / 4;
      automatic int group_id = (key & ~31) | group;
      automatic logic [WORDS_PER_LINE*CHECK_W-1:0] device = dev_check[group_id][(key%4)*64+:64];
      if (device !== want_check[key])
        fail($sformatf(
             "line %h: device check bytes %h, newest data needs %h", key, device, want_check[key]));
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        automatic logic [CHECK_W-1:0] good = encode(dev_data[key][w*64+:64]);
        if (want_check[key][w*8+:8] !== good && want_check[key][w*8+:8] !== (good ^ CHECK_POISON))
          fail($sformatf("line %h word %0d: device check byte does not match its data", key, w));
      end
    end
    if (stats.hit_count !== 32'(hits_since_reset))
      fail($sformatf("hit count %0d, model %0d", stats.hit_count, hits_since_reset));
    if (stats.miss_count !== 32'(misses_since_reset))
      fail($sformatf("miss count %0d, model %0d", stats.miss_count, misses_since_reset));
    if (stats.fill_count !== 32'(fills_since_reset))
      fail($sformatf("fill count %0d, model %0d", stats.fill_count, fills_since_reset));
    if (stats.wb_count !== 32'(wbs_since_reset))
      fail($sformatf("write-back count %0d, model %0d", stats.wb_count, wbs_since_reset));
    check_saturation();

    // coverage the checks above depend on
    if (gids_cached < CBC_ENTRIES + 1)
      fail($sformatf("only %0d groups cached since reset", gids_cached));
    if (wb_replays == 0) fail("no write-back replayed");
    if (data_replays == 0) fail("no data burst replayed");
    if (dep_fill_same == 0) fail("no fill and deposit to one entry in one cycle");
    if (resets_in_traffic == 0) fail("no reset under traffic");
    if (fwd_picks == 0) fail("no forwarded read");
    if (scrub_fixed == 0) fail("no scrub wrote a corrected line back");
    if (busy_lookups == 0) fail("no lookup met an entry being written back");
    if (stall_compared == 0) fail("stall_o never compared while the model expects it high");
    if (model_pins_max < 4) fail($sformatf("at most %0d pins on one entry", model_pins_max));
    if (flush_ends < 3) fail($sformatf("only %0d flushes ended", flush_ends));
    if (stats_clears == 0) fail("counters never cleared");

    $display("cbc: %0d cycles, %0d retired, %0d decodes, %0d probes", cycle, retired, decodes,
             probes);
    $display("cbc: fills on hit %0d, skipped bytes %0d (written back meanwhile %0d)", fills_on_hit,
             fill_skips_valid, fill_skips_cleaned);
    $display("cbc: stall cycles %0d (all pinned %0d, all dirty %0d), write-backs under stall %0d",
             stall_cycles, block_pinned, block_dirty, wb_stall_takes);
    $display("cbc: retries %0d, corrected words %0d, poisoned reads %0d", retries, corrected,
             poisoned_reads);
    $display("cbc: write-back acks %0d, replayed write-backs %0d, replayed data bursts %0d",
             wb_acks, wb_replays, data_replays);
    $display("cbc: groups cached since reset %0d, unpin pairs %0d, fill with deposit %0d",
             gids_cached, dep_unpin_pairs, dep_fill_same);
    $display("cbc: most fills pending on one entry %0d (from the fill chain on)", fill_pend_max);
    $display("cbc: most pins on one entry %0d, fills not covered by a pending fill %0d",
             model_pins_max, uncovered_fills);
    $display("cbc: scrub lines written back %0d, stall_o compared high %0d times", scrub_fixed,
             stall_compared);
    $display("cbc: lookups of entries being written back %0d, write-back picks with a deposit %0d",
             busy_lookups, wb_pick_with_dep);
    $display("cbc: flushes %0d, ended %0d, busy cycles %0d, fills held back %0d", flushes,
             flush_ends, flush_busy_cycles, fill_held);
    name = $sformatf("tb_cbc NUM_BANKS=%0d ROW_BITS=%0d QUEUE_DEPTH=%0d", NUM_BANKS, ROW_BITS,
                     QUEUE_DEPTH);
    if (error_count != 0) $fatal(1, "FAIL %s: %0d errors", name, error_count);
    $display("PASS %s", name);
    $finish;
  end

endmodule
