`include "bhm_assert.svh"

module tb_host_port
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned ROB_ENTRIES = 128;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned RANDOM_BURSTS = 400;
  localparam int unsigned MAP_BURSTS = 200;

  // lines a held pseudo channel absorbs in each direction before its splitter stops
  localparam int unsigned HELD_READS = 4;
  localparam int unsigned HELD_WRITES = 4;
  localparam int unsigned HOLD_CYCLES = 3000;

  // once W stops, AW stops when this many lines wait for their data
  localparam int unsigned AW_WAIT_LINES = 4;
  localparam int unsigned OPEN_BURSTS = 16;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // cycle watchdog: a passing run takes about 33,000 cycles
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // dut ports
  cfg_map_t                                                        cfg_map;
  logic       [  AXI_ID_W-1:0]                                     awid;
  logic       [AXI_ADDR_W-1:0]                                     awaddr;
  logic       [           7:0]                                     awlen;
  logic       [           2:0]                                     awsize;
  logic       [           1:0]                                     awburst;
  logic                                                            awvalid;
  logic                                                            awready;
  logic       [AXI_DATA_W-1:0]                                     wdata;
  logic       [AXI_STRB_W-1:0]                                     wstrb;
  logic                                                            wlast;
  logic                                                            wvalid;
  logic                                                            wready;
  logic       [  AXI_ID_W-1:0]                                     bid;
  logic       [           1:0]                                     bresp;
  logic                                                            bvalid;
  logic                                                            bready;
  logic       [  AXI_ID_W-1:0]                                     arid;
  logic       [AXI_ADDR_W-1:0]                                     araddr;
  logic       [           7:0]                                     arlen;
  logic       [           2:0]                                     arsize;
  logic       [           1:0]                                     arburst;
  logic                                                            arvalid;
  logic                                                            arready;
  logic                                                            rob_valid;
  logic                                                            rob_ready;
  logic       [  AXI_ID_W-1:0]                                     rob_id;
  logic       [           8:0]                                     rob_beats;
  logic                                                            rob_last;
  logic                                                            rob_decerr;
  logic       [ ROB_IDX_W-1:0]                                     rob_idx;
  logic       [    NUM_PC-1:0]                                     ins_valid;
  line_req_t  [    NUM_PC-1:0]                                     ins_req;
  logic       [    NUM_PC-1:0]                                     ins_ready;
  logic       [    NUM_PC-1:0]                                     rd_en;
  logic       [    NUM_PC-1:0][      WDB_IDX_W-1:0]                rd_idx;
  logic       [    NUM_PC-1:0]                                     rd_half;
  logic       [    NUM_PC-1:0][        BURST_W-1:0]                rd_data;
  logic       [    NUM_PC-1:0][    BURST_BYTES-1:0]                rd_ben;
  logic       [    NUM_PC-1:0][WORDS_PER_BURST-1:0]                rd_poison;
  logic       [    NUM_PC-1:0][                1:0]                free_valid;
  logic       [    NUM_PC-1:0][                1:0][WDB_IDX_W-1:0] free_idx;
  logic       [    NUM_PC-1:0]                                     merge_valid;
  merge_req_t [    NUM_PC-1:0]                                     merge_req;
  logic       [    NUM_PC-1:0]                                     merge_ready;
  logic                                                            scrub_req;
  logic                                                            scrub_gnt;
  logic       [ WDB_IDX_W-1:0]                                     scrub_idx;

  bhm_host_port #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_map_i         (cfg_map),
      .s_axi_awid_i      (awid),
      .s_axi_awaddr_i    (awaddr),
      .s_axi_awlen_i     (awlen),
      .s_axi_awsize_i    (awsize),
      .s_axi_awburst_i   (awburst),
      .s_axi_awlock_i    (1'b0),
      .s_axi_awvalid_i   (awvalid),
      .s_axi_awready_o   (awready),
      .s_axi_wdata_i     (wdata),
      .s_axi_wstrb_i     (wstrb),
      .s_axi_wlast_i     (wlast),
      .s_axi_wvalid_i    (wvalid),
      .s_axi_wready_o    (wready),
      .s_axi_bid_o       (bid),
      .s_axi_bresp_o     (bresp),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (bready),
      .s_axi_arid_i      (arid),
      .s_axi_araddr_i    (araddr),
      .s_axi_arlen_i     (arlen),
      .s_axi_arsize_i    (arsize),
      .s_axi_arburst_i   (arburst),
      .s_axi_arlock_i    (1'b1),
      .s_axi_arvalid_i   (arvalid),
      .s_axi_arready_o   (arready),
      .rob_alloc_valid_o (rob_valid),
      .rob_alloc_ready_i (rob_ready),
      .rob_alloc_id_o    (rob_id),
      .rob_alloc_beats_o (rob_beats),
      .rob_alloc_last_o  (rob_last),
      .rob_alloc_decerr_o(rob_decerr),
      .rob_alloc_idx_i   (rob_idx),
      .ins_valid_o       (ins_valid),
      .ins_req_o         (ins_req),
      .ins_ready_i       (ins_ready),
      .wdb_rd_en_i       (rd_en),
      .wdb_rd_idx_i      (rd_idx),
      .wdb_rd_half_i     (rd_half),
      .wdb_rd_data_o     (rd_data),
      .wdb_rd_ben_o      (rd_ben),
      .wdb_rd_poison_o   (rd_poison),
      .wdb_free_valid_i  (free_valid),
      .wdb_free_idx_i    (free_idx),
      .merge_valid_i     (merge_valid),
      .merge_req_i       (merge_req),
      .merge_ready_o     (merge_ready),
      .scrub_alloc_req_i (scrub_req),
      .scrub_alloc_gnt_o (scrub_gnt),
      .scrub_alloc_idx_o (scrub_idx)
  );

  // model records
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    int                    seq;
  } ax_t;

  typedef struct {
    logic                  pc;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
    logic                  decerr;
  } loc_t;

  typedef struct {
    logic [AXI_ID_W-1:0]  id;
    int                   beats;
    logic                 last;
    loc_t                 loc;
    int                   seq;
    logic [ROB_IDX_W-1:0] idx;
  } rd_line_t;

  typedef struct {
    loc_t                  loc;
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strb;
    int                    seq;
  } wr_line_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
    int                  seq;
    int                  lines;
    int                  w_index;
  } b_exp_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  typedef struct {
    logic [WDB_IDX_W-1:0]      slot;
    logic [LINE_W-1:0]         data;
    logic [LINE_BYTES-1:0]     strb;
    logic [WORDS_PER_LINE-1:0] poison;
  } readback_t;

  // a merge waiting for its turn, and what the slot holds once it is taken
  typedef struct {
    merge_req_t req;
    readback_t  after;
  } merge_item_t;

  typedef struct {
    logic      valid;
    logic      half;
    readback_t item;
  } rd_pipe_t;

  typedef struct {
    int unsigned          due;
    logic [ROB_IDX_W-1:0] idx;
  } release_t;

  typedef struct {
    int unsigned          due;
    logic [WDB_IDX_W-1:0] slot;
  } free_t;

  // stimulus and expectation queues
  ax_t                         ar_q               [        $];
  ax_t                         aw_q               [        $];
  beat_t                       w_q                [        $];
  rd_line_t                    exp_rob            [        $];
  rd_line_t                    exp_rd_ins         [   NUM_PC] [     $];
  wr_line_t                    exp_wr             [   NUM_PC] [     $];
  b_exp_t                      exp_b              [        $];
  int                          b_through          [int]       [NUM_PC];
  readback_t                   readback_q         [   NUM_PC] [     $];
  free_t                       free_q             [   NUM_PC] [     $];
  free_t                       held_free          [        $];
  free_t                       scrub_free_q       [   NUM_PC] [     $];
  merge_item_t                 merge_q            [   NUM_PC] [     $];
  bit                          slot_owned         [WDB_DEPTH];
  release_t                    rob_release        [        $];
  logic        [ROB_IDX_W-1:0] rob_pool           [        $];
  int                          ar_snapshot        [int]       [NUM_PC];
  int                          ins_of_seq         [int];

  // knobs
  int unsigned                 ax_gap_pct;
  int unsigned                 w_gap_pct;
  int unsigned                 b_ready_pct;
  int unsigned                 rob_ready_pct;
  int unsigned                 ins_ready_pct;
  int unsigned                 rob_hold_max;
  int unsigned                 free_hold_max;
  bit                          w_hold;
  bit                          hold_frees;
  bit                          narrow_strobes;
  int unsigned                 merge_pct;
  int unsigned                 scrub_pct;
  int unsigned                 unstrobed_pct;
  bit                          use_unstrobed_mask;
  logic        [         31:0] unstrobed_mask;

  // progress counters
  int unsigned                 seq_next;
  int unsigned                 wr_lines_total;
  int unsigned                 wr_ins_count;
  int unsigned                 rd_ins_count;
  int                          b_lines_done       [   NUM_PC];
  int                          wr_lines_pc        [   NUM_PC];
  int                          wr_ins_pc          [   NUM_PC];
  int unsigned                 rd_ins_pc          [   NUM_PC];
  int unsigned                 first_ins_pc       [   NUM_PC];
  int unsigned                 last_ins_pc        [   NUM_PC];
  int unsigned                 write_bursts;
  int unsigned                 w_bursts_done;
  bit                          hold_pc            [   NUM_PC];
  int unsigned                 hold_left          [   NUM_PC];
  int unsigned                 hold_rate;
  int unsigned                 hold_len_max;
  int unsigned                 holds_done;
  int unsigned                 w_beat_count;
  int unsigned                 aw_beat_count;
  int unsigned                 aw_burst_count;
  int unsigned                 last_ar_hs;
  int unsigned                 last_aw_hs;
  int unsigned                 last_b_hs;
  int unsigned                 last_rob_hs;
  int unsigned                 last_rd_ins;
  int unsigned                 first_rd_ins;
  int unsigned                 first_w_beat;
  int unsigned                 last_w_beat;
  int unsigned                 merges_done;
  int unsigned                 scrub_merges;
  int unsigned                 scrub_allocs;
  int unsigned                 poisoned_words;
  int unsigned                 dual_frees;
  int unsigned                 merge_contended;
  int unsigned                 w_held_by_merge;
  int unsigned                 empty_lines;

  function automatic int unsigned urand(int unsigned n);
    return (n == 0) ? 0 : $urandom % n;
  endfunction

  function automatic bit chance(int unsigned pct);
    return urand(100) < pct;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rand_line();
    logic [AXI_DATA_W-1:0] v;
    for (int i = 0; i < AXI_DATA_W / 32; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  // reference address map
  function automatic logic [LINE_ADDR_W-1:0] map_used(cfg_map_t m);
    logic [LINE_ADDR_W-1:0] used;
    int sels[$];
    used = '0;
    sels.push_back(int'(m.pc_sel));
    for (int i = 0; i < BANK_W; i++) sels.push_back(int'(m.bank_sel[i]));
    for (int i = 0; i < ROW_BITS; i++) sels.push_back(int'(m.row_sel[i]));
    for (int i = 0; i < SLOT_W; i++) sels.push_back(int'(m.slot_sel[i]));
    foreach (sels[k]) if (sels[k] < LINE_ADDR_W) used[sels[k]] = 1'b1;
    return used;
  endfunction

  function automatic logic take(logic [LINE_ADDR_W-1:0] la, logic [MAP_SEL_W-1:0] sel);
    if (int'(sel) >= LINE_ADDR_W) return 1'b0;
    return la[sel];
  endfunction

  function automatic loc_t ref_map(logic [LINE_ADDR_W-1:0] la, cfg_map_t m);
    loc_t loc;
    logic parity;
    loc = '{default: '0};
    loc.pc = take(la, m.pc_sel);
    for (int i = 0; i < ROW_BITS; i++) loc.row[i] = take(la, m.row_sel[i]);
    for (int i = 0; i < SLOT_W; i++) loc.slot[i] = take(la, m.slot_sel[i]);
    for (int i = 0; i < BANK_W; i++) begin
      parity = 1'b0;
      for (int j = 0; j < MAX_ROW_W; j++) parity ^= loc.row[j] & m.bank_xor[i][j];
      loc.bank[i] = take(la, m.bank_sel[i]) ^ parity;
    end
    loc.decerr = (int'(loc.slot) >= DATA_SLOTS) || ((la & ~map_used(m)) != '0);
    return loc;
  endfunction

  // beat addresses and byte lanes as the AXI specification defines them
  task automatic beat_lanes(input ax_t a, input int n, output logic [AXI_ADDR_W-1:0] addr_n,
                            output int lower, output int upper);
    longint nb, bl, aligned, wrap_base, an;
    nb = longint'(1) << a.size;
    bl = longint'(a.len) + 1;
    aligned = (longint'(a.addr) / nb) * nb;
    if (a.burst == AXI_BURST_FIXED || n == 0) begin
      an = longint'(a.addr);
      lower = int'(an % longint'(LINE_BYTES));
      upper = int'(aligned % longint'(LINE_BYTES)) + int'(nb) - 1;
    end else begin
      an = aligned + longint'(n) * nb;
      if (a.burst == AXI_BURST_WRAP) begin
        wrap_base = (longint'(a.addr) / (nb * bl)) * (nb * bl);
        if (an >= wrap_base + nb * bl) an -= nb * bl;
      end
      lower = int'(an % longint'(LINE_BYTES));
      upper = lower + int'(nb) - 1;
    end
    addr_n = AXI_ADDR_W'(an);
  endtask

  // expected lines of a read burst
  task automatic expect_read(input ax_t a);
    logic [AXI_ADDR_W-1:0] an;
    logic [LINE_ADDR_W-1:0] line, prev;
    int lower, upper;
    rd_line_t cur;
    bit open;
    open = 0;
    for (int n = 0; n <= int'(a.len); n++) begin
      beat_lanes(a, n, an, lower, upper);
      line = an[AXI_ADDR_W-1:LINE_OFFSET_W];
      if (open && line == prev) begin
        cur.beats++;
      end else begin
        if (open) exp_rob.push_back(cur);
        cur.id = a.id;
        cur.beats = 1;
        cur.last = 1'b0;
        cur.loc = ref_map(line, cfg_map);
        cur.seq = a.seq;
        cur.idx = '0;
        open = 1;
      end
      prev = line;
    end
    cur.last = 1'b1;
    exp_rob.push_back(cur);
  endtask

  // a line without strobes leaves the port without a queue request
  task automatic expect_line(input wr_line_t line);
    if (line.strb == '0) begin
      empty_lines++;
    end else begin
      exp_wr[line.loc.pc].push_back(line);
      wr_lines_total++;
      wr_lines_pc[line.loc.pc]++;
    end
  endtask

  // expected lines, W beats and response of a write burst
  task automatic expect_write(input ax_t a);
    logic [AXI_ADDR_W-1:0] an;
    logic [LINE_ADDR_W-1:0] line, prev;
    int lower, upper;
    wr_line_t cur;
    beat_t beat;
    b_exp_t b;
    bit open;
    bit dropped;
    bit unstrobed;
    int line_index;
    logic [AXI_STRB_W-1:0] lanes;
    logic [AXI_DATA_W-1:0] mask;
    int lines_before[NUM_PC];
    lines_before = wr_lines_pc;
    open = 0;
    dropped = 0;
    unstrobed = 0;
    line_index = -1;
    for (int n = 0; n <= int'(a.len); n++) begin
      beat_lanes(a, n, an, lower, upper);
      line = an[AXI_ADDR_W-1:LINE_OFFSET_W];
      if (!(open && line == prev)) begin
        if (open) begin
          if (cur.loc.decerr) dropped = 1;
          else expect_line(cur);
        end
        cur.loc = ref_map(line, cfg_map);
        cur.data = 'x;
        cur.strb = '0;
        cur.seq = a.seq;
        open = 1;
        line_index++;
        unstrobed = use_unstrobed_mask ? unstrobed_mask[line_index%32] : chance(unstrobed_pct);
      end
      lanes = '0;
      for (int k = lower; k <= upper; k++) lanes[k] = 1'b1;
      beat.data = rand_line();
      mask = rand_line();
      beat.strb = (narrow_strobes && chance(30)) ? (lanes & mask[AXI_STRB_W-1:0]) : lanes;
      if (unstrobed) beat.strb = '0;
      beat.last = (n == int'(a.len));
      w_q.push_back(beat);
      for (int k = 0; k < AXI_STRB_W; k++) begin
        if (beat.strb[k]) begin
          cur.data[8*k+:8] = beat.data[8*k+:8];
          cur.strb[k] = 1'b1;
        end
      end
      prev = line;
    end
    if (cur.loc.decerr) dropped = 1;
    else expect_line(cur);
    b.id = a.id;
    b.resp = dropped ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    b.seq = a.seq;
    b.lines = 0;
    for (int p = 0; p < NUM_PC; p++) b.lines += wr_lines_pc[p] - lines_before[p];
    b.w_index = int'(write_bursts++);
    b_through[b.w_index] = wr_lines_pc;
    exp_b.push_back(b);
  endtask

  // random legal burst
  function automatic ax_t rand_burst(int unsigned hole_pct);
    ax_t a;
    logic [LINE_ADDR_W-1:0] la, used;
    int unsigned nb, max_beats, beats, pick;
    used = map_used(cfg_map);
    for (int i = 0; i < LINE_ADDR_W; i++) la[i] = 1'($urandom_range(0, 1));
    la &= used;
    if (chance(hole_pct)) la[urand(LINE_ADDR_W)] = 1'b1;
    a.id = chance(80) ? AXI_ID_W'(urand(8)) : AXI_ID_W'($urandom);
    a.size = chance(60) ? 3'd6 : 3'(urand(7));
    nb = 1 << a.size;
    a.addr = {la, 6'(urand(LINE_BYTES))};
    pick = urand(100);
    a.seq = 0;
    if (pick < 10) begin
      a.burst = AXI_BURST_FIXED;
      a.len   = 8'(urand(16));
    end else if (pick < 30) begin
      a.burst = AXI_BURST_WRAP;
      a.len   = 8'((2 << urand(4)) - 1);
      a.addr  = a.addr & ~AXI_ADDR_W'(nb - 1);
    end else begin
      a.burst = AXI_BURST_INCR;
      if (chance(50)) a.addr = a.addr & ~AXI_ADDR_W'(nb - 1);
      max_beats = (PAGE_BYTES - (int'(a.addr[11:0]) / nb) * nb) / nb;
      pick = urand(100);
      beats = (pick < 60) ? 1 + urand(4) : (pick < 90) ? 1 + urand(64) : 1 + urand(256);
      if (beats > max_beats) beats = max_beats;
      a.len = 8'(beats - 1);
    end
    return a;
  endfunction

  task automatic queue_read(input ax_t a);
    a.seq = int'(seq_next++);
    expect_read(a);
    ar_q.push_back(a);
  endtask

  task automatic queue_write(input ax_t a);
    a.seq = int'(seq_next++);
    expect_write(a);
    aw_q.push_back(a);
  endtask

  task automatic tb_error(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit loc_match(line_req_t r, loc_t e);
    return r.bank == e.bank && r.row == e.row && r.slot == e.slot;
  endfunction

  // The merge fills every byte without a strobe, and a word that is not fully
  // strobed takes the poison of the merge.
  function automatic merge_item_t make_merge(logic [WDB_IDX_W-1:0] slot, logic [LINE_W-1:0] data,
                                             logic [LINE_BYTES-1:0] strb, bit scrub);
    merge_item_t m;
    m.req.qidx    = QIDX_W'($urandom);
    m.req.scrub   = scrub;
    m.req.wdb_idx = slot;
    m.req.poison  = chance(50) ? WORDS_PER_LINE'($urandom) : '0;
    m.req.data    = rand_line();
    m.after.slot  = slot;
    m.after.strb  = '1;
    for (int k = 0; k < LINE_BYTES; k++) begin
      m.after.data[8*k+:8] = strb[k] ? data[8*k+:8] : m.req.data[8*k+:8];
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      m.after.poison[w] = m.req.poison[w] && !(&strb[8*w+:8]);
    end
    return m;
  endfunction

  // AR, AW and W masters
  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        last_ar_hs <= cycle;
        ar_snapshot[ar_q[0].seq] = b_lines_done;
        void'(ar_q.pop_front());
      end
      if (!arvalid || arready) begin
        arvalid <= 1'b0;
        if (ar_q.size() > 0 && !chance(ax_gap_pct)) begin
          arvalid <= 1'b1;
          arid    <= ar_q[0].id;
          araddr  <= ar_q[0].addr;
          arlen   <= ar_q[0].len;
          arsize  <= ar_q[0].size;
          arburst <= ar_q[0].burst;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        last_aw_hs <= cycle;
        aw_beat_count <= aw_beat_count + int'(awlen) + 1;
        aw_burst_count <= aw_burst_count + 1;
        void'(aw_q.pop_front());
      end
      if (!awvalid || awready) begin
        awvalid <= 1'b0;
        if (aw_q.size() > 0 && !chance(ax_gap_pct)) begin
          awvalid <= 1'b1;
          awid    <= aw_q[0].id;
          awaddr  <= aw_q[0].addr;
          awlen   <= aw_q[0].len;
          awsize  <= aw_q[0].size;
          awburst <= aw_q[0].burst;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (wvalid && wready) begin
        if (wlast) w_bursts_done++;
        void'(w_q.pop_front());
        w_beat_count <= w_beat_count + 1;
        if (w_beat_count == 0) first_w_beat <= cycle;
        last_w_beat <= cycle;
      end
      if (!wvalid || wready) begin
        wvalid <= 1'b0;
        if (w_q.size() > 0 && !w_hold && !chance(w_gap_pct)) begin
          wvalid <= 1'b1;
          wdata  <= w_q[0].data;
          wstrb  <= w_q[0].strb;
          wlast  <= w_q[0].last;
        end
      end
    end
  end

  // B slave side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        int b_index;
        last_b_hs <= cycle;
        b_index = -1;
        foreach (exp_b[i]) begin
          if (b_index < 0 && exp_b[i].id == bid) b_index = i;
        end
        if (b_index < 0) begin
          tb_error($sformatf("unexpected B id %h", bid));
        end else begin
          b_exp_t b;
          b = exp_b[b_index];
          if (bresp !== b.resp) begin
            tb_error($sformatf("B id %h resp %0d, expected resp %0d", bid, bresp, b.resp));
          end
          if (!ins_of_seq.exists(b.seq)) ins_of_seq[b.seq] = 0;
          if (ins_of_seq[b.seq] != b.lines) begin
            tb_error($sformatf(
                     "B before its lines were queued (%0d of %0d)", ins_of_seq[b.seq], b.lines));
          end
          if (w_bursts_done <= b.w_index) tb_error("B before the last W beat of its burst");
          ins_of_seq.delete(b.seq);
          exp_b.delete(b_index);

          // lines of the bursts answered so far without a gap in AW order
          if (exp_b.size() == 0) b_lines_done <= b_through[write_bursts-1];
          else if (exp_b[0].w_index > 0) b_lines_done <= b_through[exp_b[0].w_index-1];
        end
      end
      bready <= chance(b_ready_pct);
    end
  end

  // reorder buffer model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_ready <= 1'b0;
    end else begin
      if (rob_valid && rob_ready) begin
        last_rob_hs <= cycle;
        if (exp_rob.size() == 0) begin
          tb_error("unexpected reorder buffer allocation");
        end else begin
          rd_line_t e;
          e = exp_rob.pop_front();
          if (rob_id !== e.id || int'(rob_beats) != e.beats || rob_last !== e.last ||
              rob_decerr !== e.loc.decerr) begin
            tb_error($sformatf(
                     "alloc id %h beats %0d last %0b decerr %0b, expected %h %0d %0b %0b",
                     rob_id,
                     rob_beats,
                     rob_last,
                     rob_decerr,
                     e.id,
                     e.beats,
                     e.last,
                     e.loc.decerr
                     ));
          end
          e.idx = rob_pool.pop_front();
          if (e.loc.decerr) rob_release.push_back('{cycle + urand(rob_hold_max + 1), e.idx});
          else exp_rd_ins[e.loc.pc].push_back(e);
        end
      end
      for (int i = rob_release.size() - 1; i >= 0; i--) begin
        if (rob_release[i].due <= cycle) begin
          rob_pool.push_back(rob_release[i].idx);
          rob_release.delete(i);
        end
      end
      rob_ready <= chance(rob_ready_pct) && rob_pool.size() > 0;
      rob_idx   <= (rob_pool.size() > 0) ? rob_pool[0] : '0;
    end
  end

  // queue models
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_ready <= '0;
    end else begin
      for (int p = 0; p < NUM_PC; p++) begin
        if (ins_valid[p] && ins_ready[p]) begin
          if (ins_req[p].write) begin
            if (exp_wr[p].size() == 0) begin
              tb_error($sformatf("unexpected write line on pc %0d", p));
            end else begin
              wr_line_t e;
              e = exp_wr[p].pop_front();
              if (!loc_match(ins_req[p], e.loc) || e.loc.pc != 1'(p)) begin
                tb_error($sformatf(
                         "write line pc %0d bank %0d row %0d slot %0d, expected %0d %0d %0d %0d",
                         p,
                         ins_req[p].bank,
                         ins_req[p].row,
                         ins_req[p].slot,
                         e.loc.pc,
                         e.loc.bank,
                         e.loc.row,
                         e.loc.slot
                         ));
              end
              for (int w = 0; w < WORDS_PER_LINE; w++) begin
                if (ins_req[p].word_full[w] !== (&e.strb[8*w+:8]) ||
                    ins_req[p].word_part[w] !== (|e.strb[8*w+:8] && !(&e.strb[8*w+:8]))) begin
                  tb_error($sformatf(
                           "word %0d full/part %0b%0b for strobes %h",
                           w,
                           ins_req[p].word_full[w],
                           ins_req[p].word_part[w],
                           e.strb[8*w+:8]
                           ));
                end
              end
              if (slot_owned[ins_req[p].wdb_idx]) begin
                tb_error($sformatf("write line in slot %0d, which is in use", ins_req[p].wdb_idx));
              end
              slot_owned[ins_req[p].wdb_idx] = 1'b1;
              if (chance(merge_pct)) begin
                merge_q[p].push_back(make_merge(ins_req[p].wdb_idx, e.data, e.strb, 1'b0));
              end else begin
                readback_q[p].push_back('{ins_req[p].wdb_idx, e.data, e.strb, '0});
              end
              wr_ins_count++;
              wr_ins_pc[p]++;
              if (!ins_of_seq.exists(e.seq)) ins_of_seq[e.seq] = 0;
              ins_of_seq[e.seq]++;
            end
          end else begin
            if (exp_rd_ins[p].size() == 0) begin
              tb_error($sformatf("unexpected read line on pc %0d", p));
            end else begin
              rd_line_t e;
              e = exp_rd_ins[p].pop_front();
              if (!loc_match(
                      ins_req[p], e.loc
                  ) || e.loc.pc != 1'(p) || ins_req[p].rob_idx !== e.idx) begin
                tb_error($sformatf(
                         "read line pc %0d bank %0d row %0d slot %0d idx %0d, expected %0d %0d %0d %0d %0d",
                         p,
                         ins_req[p].bank,
                         ins_req[p].row,
                         ins_req[p].slot,
                         ins_req[p].rob_idx,
                         e.loc.pc,
                         e.loc.bank,
                         e.loc.row,
                         e.loc.slot,
                         e.idx
                         ));
              end
              if (ar_snapshot.exists(e.seq) && wr_ins_pc[p] < ar_snapshot[e.seq][p]) begin
                tb_error("read overtook a write that had been answered before its AR");
              end
              rob_release.push_back('{cycle + 1 + urand(rob_hold_max), e.idx});
              rd_ins_count++;
              rd_ins_pc[p]++;
              if (rd_ins_count == 1) first_rd_ins = cycle;
              last_rd_ins = cycle;
            end
          end
        end
        if (ins_valid[p] && ins_ready[p]) begin
          if (first_ins_pc[p] == 0) first_ins_pc[p] = cycle;
          last_ins_pc[p] = cycle;
        end
        if (hold_left[p] != 0) begin
          hold_left[p]--;
        end else if (urand(10000) < hold_rate) begin
          hold_left[p] = 1 + urand(hold_len_max);
          holds_done++;
        end
        ins_ready[p] <= !hold_pc[p] && hold_left[p] == 0 && chance(ins_ready_pct);
      end
    end
  end

  // merge masters, one per pseudo channel, and the arbitration they see
  logic last_merge_pc;
  bit   merge_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid   <= '0;
      last_merge_pc <= 1'b1;
    end else begin
      if ((merge_ready & ~merge_valid) != '0) tb_error("merge ready without a merge");
      if (!$onehot0(merge_ready)) tb_error("two merges taken in one cycle");
      if (merge_valid != '0 && merge_ready == '0) tb_error("no merge taken while one waits");
      if (merge_valid != '0 && wready) tb_error("W ready in a merge cycle");
      if (merge_valid != '0 && wvalid) w_held_by_merge++;
      if (&merge_valid) begin
        merge_contended++;
        if (!merge_ready[!last_merge_pc]) tb_error("merges not taken in turn");
      end
      for (int p = 0; p < NUM_PC; p++) begin
        if (merge_valid[p] && merge_ready[p]) begin
          merge_item_t m;
          m = merge_q[p].pop_front();
          readback_q[p].push_back(m.after);
          last_merge_pc <= 1'(p);
          merges_done++;
          if (m.req.scrub) scrub_merges++;
          foreach (m.after.poison[w]) if (m.after.poison[w]) poisoned_words++;
        end
      end
      for (int p = 0; p < NUM_PC; p++) begin
        if (!merge_valid[p] || merge_ready[p]) begin
          merge_valid[p] <= 1'b0;
          if (merge_q[p].size() > 0 && !merge_hold && !chance(w_gap_pct)) begin
            merge_valid[p] <= 1'b1;
            merge_req[p]   <= merge_q[p][0].req;
          end
        end
      end
    end
  end

  // scrub slot requests, held until granted; a scrub slot is merged or freed unwritten
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_req <= 1'b0;
    end else begin
      if (scrub_gnt && !scrub_req) tb_error("scrub slot granted without a request");
      if (scrub_req && scrub_gnt) begin
        int p;
        p = urand(NUM_PC);
        if (slot_owned[scrub_idx]) tb_error($sformatf("scrub slot %0d is in use", scrub_idx));
        slot_owned[scrub_idx] = 1'b1;
        scrub_allocs++;
        if (chance(50)) scrub_free_q[p].push_back('{cycle + urand(free_hold_max + 1), scrub_idx});
        else merge_q[p].push_back(make_merge(scrub_idx, '0, '0, 1'b1));
      end
      scrub_req <= (scrub_req && !scrub_gnt) || chance(scrub_pct);
    end
  end

  // write buffer reads, checked one cycle after the read
  rd_pipe_t rd_pipe_a[NUM_PC];
  rd_pipe_t rd_pipe_b[NUM_PC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en <= '0;
      free_valid <= '0;
      for (int p = 0; p < NUM_PC; p++) begin
        rd_pipe_a[p].valid = 1'b0;
        rd_pipe_b[p].valid = 1'b0;
      end
    end else begin
      int frees_now;
      frees_now = 0;
      for (int p = 0; p < NUM_PC; p++) begin
        rd_pipe_t issue;
        if (rd_pipe_b[p].valid) begin
          logic [BURST_W-1:0] exp_data;
          logic [BURST_BYTES-1:0] exp_ben;
          int h;
          h = int'(rd_pipe_b[p].half);
          exp_data = rd_pipe_b[p].item.data[BURST_W*h+:BURST_W];
          exp_ben = rd_pipe_b[p].item.strb[BURST_BYTES*h+:BURST_BYTES];
          if (rd_poison[p] !== rd_pipe_b[p].item.poison[WORDS_PER_BURST*h+:WORDS_PER_BURST]) begin
            tb_error($sformatf(
                     "pc %0d slot %0d half %0d poison %b, expected %b",
                     p,
                     rd_pipe_b[p].item.slot,
                     h,
                     rd_poison[p],
                     rd_pipe_b[p].item.poison[WORDS_PER_BURST*h+:WORDS_PER_BURST]
                     ));
          end
          if (rd_ben[p] !== exp_ben) begin
            tb_error($sformatf(
                     "pc %0d slot %0d half %0d ben %h, expected %h",
                     p,
                     rd_pipe_b[p].item.slot,
                     h,
                     rd_ben[p],
                     exp_ben
                     ));
          end
          for (int k = 0; k < BURST_BYTES; k++) begin
            if (exp_ben[k] && rd_data[p][8*k+:8] !== exp_data[8*k+:8]) begin
              tb_error($sformatf(
                       "pc %0d slot %0d half %0d byte %0d is %h, expected %h",
                       p,
                       rd_pipe_b[p].item.slot,
                       h,
                       k,
                       rd_data[p][8*k+:8],
                       exp_data[8*k+:8]
                       ));
            end
          end
          if (h == 1) begin
            if (hold_frees) held_free.push_back('{0, rd_pipe_b[p].item.slot});
            else free_q[p].push_back('{cycle + urand(free_hold_max + 1), rd_pipe_b[p].item.slot});
          end
        end
        rd_pipe_b[p] = rd_pipe_a[p];

        issue.valid  = 1'b0;
        issue.half   = 1'b0;
        issue.item   = '{default: '0};
        if (rd_pipe_a[p].valid && rd_pipe_a[p].half == 1'b0) begin
          issue = rd_pipe_a[p];
          issue.half = 1'b1;
        end else if (readback_q[p].size() > 0 && chance(70)) begin
          issue.valid = 1'b1;
          issue.half  = 1'b0;
          issue.item  = readback_q[p].pop_front();
        end
        rd_pipe_a[p] = issue;
        rd_en[p] <= issue.valid;
        rd_idx[p] <= issue.item.slot;
        rd_half[p] <= issue.half;

        free_valid[p] <= '0;
        if (free_q[p].size() > 0 && free_q[p][0].due <= cycle) begin
          free_valid[p][0] <= 1'b1;
          free_idx[p][0]   <= free_q[p][0].slot;
          slot_owned[free_q[p][0].slot] = 1'b0;
          void'(free_q[p].pop_front());
          frees_now++;
        end
        if (scrub_free_q[p].size() > 0 && scrub_free_q[p][0].due <= cycle) begin
          free_valid[p][1] <= 1'b1;
          free_idx[p][1]   <= scrub_free_q[p][0].slot;
          slot_owned[scrub_free_q[p][0].slot] = 1'b0;
          void'(scrub_free_q[p].pop_front());
          frees_now++;
        end
      end
      if (frees_now >= 2) dual_frees++;
    end
  end

  // test control
  task automatic reset_models();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    exp_rob.delete();
    for (int p = 0; p < NUM_PC; p++) begin
      exp_rd_ins[p].delete();
      exp_wr[p].delete();
      b_lines_done[p] = 0;
      wr_lines_pc[p]  = 0;
      wr_ins_pc[p]    = 0;
      rd_ins_pc[p]    = 0;
      hold_pc[p]      = 0;
      hold_left[p]    = 0;
    end
    ins_of_seq.delete();
    write_bursts  = 0;
    w_bursts_done = 0;
    exp_b.delete();
    b_through.delete();
    held_free.delete();
    rob_release.delete();
    ar_snapshot.delete();
    for (int p = 0; p < NUM_PC; p++) begin
      readback_q[p].delete();
      free_q[p].delete();
      scrub_free_q[p].delete();
      merge_q[p].delete();
    end
    foreach (slot_owned[i]) slot_owned[i] = 1'b0;
    rob_pool.delete();
    for (int i = 0; i < ROB_ENTRIES; i++) rob_pool.push_back(ROB_IDX_W'(i));
    wr_lines_total = 0;
    wr_ins_count   = 0;
    rd_ins_count   = 0;
    w_beat_count   = 0;
    aw_beat_count  = 0;
    aw_burst_count = 0;
  endtask

  task automatic set_knobs(input int unsigned gap, input int unsigned ready);
    ax_gap_pct = gap;
    w_gap_pct = gap;
    b_ready_pct = ready;
    rob_ready_pct = ready;
    ins_ready_pct = ready;
  endtask

  function automatic bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && exp_rob.size() == 0 &&
        exp_rd_ins[0].size() == 0 && exp_rd_ins[1].size() == 0 && exp_wr[0].size() == 0 &&
        exp_wr[1].size() == 0 && exp_b.size() == 0 &&
        readback_q[0].size() == 0 && readback_q[1].size() == 0 && !rd_pipe_a[0].valid &&
        !rd_pipe_a[1].valid && !rd_pipe_b[0].valid && !rd_pipe_b[1].valid &&
        free_q[0].size() == 0 && free_q[1].size() == 0 && !arvalid && !awvalid && !wvalid &&
        merge_q[0].size() == 0 && merge_q[1].size() == 0 && scrub_free_q[0].size() == 0 &&
        scrub_free_q[1].size() == 0 && merge_valid == '0 && !scrub_req;
  endfunction

  task automatic drain(input string name);
    int unsigned waited;
    int unsigned scrub_pct_before;
    waited = 0;
    scrub_pct_before = scrub_pct;
    scrub_pct = 0;
    while (!idle() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      tb_error($sformatf(
               "%s did not drain: ar %0d aw %0d w %0d rob %0d rd %0d wr %0d b %0d",
               name,
               ar_q.size(),
               aw_q.size(),
               w_q.size(),
               exp_rob.size(),
               exp_rd_ins[0].size() + exp_rd_ins[1].size(),
               exp_wr[0].size() + exp_wr[1].size(),
               exp_b.size()
               ));
    end
    repeat (20) @(posedge clk);
    if (ins_valid != '0 || rob_valid || bvalid) tb_error($sformatf("%s left traffic behind", name));
    foreach (slot_owned[i])
      if (slot_owned[i]) tb_error($sformatf("%s left slot %0d in use", name, i));
    scrub_pct = scrub_pct_before;
    $display("%s done at cycle %0d: %0d read lines, %0d write lines", name, cycle, rd_ins_count,
             wr_ins_count);
  endtask

  function automatic ax_t make_ax(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, int len,
                                  int size, axi_burst_e burst);
    ax_t a;
    a.id = id;
    a.addr = addr;
    a.len = 8'(len);
    a.size = 3'(size);
    a.burst = burst;
    a.seq = 0;
    return a;
  endfunction

  task automatic random_map();
    int unsigned order[LINE_ADDR_W];
    int unsigned k;
    for (int i = 0; i < LINE_ADDR_W; i++) order[i] = i;
    for (int i = LINE_ADDR_W - 1; i > 0; i--) begin
      int unsigned j, t;
      j = urand(i + 1);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    // keep one low line-address bit unmapped so that bursts cross into dropped lines
    for (int i = 0; i < 1 + BANK_W + ROW_BITS + SLOT_W; i++) begin
      if (order[i] < 6) begin
        int unsigned t;
        t = order[i];
        order[i] = order[LINE_ADDR_W-1];
        order[LINE_ADDR_W-1] = t;
        break;
      end
    end
    cfg_map = '0;
    k = 0;
    cfg_map.pc_sel = MAP_SEL_W'(order[k++]);
    for (int i = 0; i < BANK_W; i++) cfg_map.bank_sel[i] = MAP_SEL_W'(order[k++]);
    for (int i = 0; i < ROW_BITS; i++) cfg_map.row_sel[i] = MAP_SEL_W'(order[k++]);
    for (int i = 0; i < SLOT_W; i++) cfg_map.slot_sel[i] = MAP_SEL_W'(order[k++]);
    // a select past the line address reads zero
    if (chance(50)) cfg_map.row_sel[ROW_BITS-1] = MAP_SEL_W'(LINE_ADDR_W + urand(30));
    for (int i = 0; i < BANK_W; i++) begin
      for (int j = 0; j < ROW_BITS; j++) cfg_map.bank_xor[i][j] = chance(30);
    end

    // the fields of bank and row bits beyond the instance's own are unused, so any value
    // there must leave the map unchanged
    for (int i = 0; i < MAX_BANK_W; i++) begin
      if (i >= BANK_W) cfg_map.bank_sel[i] = MAP_SEL_W'(urand(64));
      for (int j = 0; j < MAX_ROW_W; j++) begin
        if (i >= BANK_W || j >= ROW_BITS) cfg_map.bank_xor[i][j] = chance(50);
      end
    end
    for (int j = ROW_BITS; j < MAX_ROW_W; j++) cfg_map.row_sel[j] = MAP_SEL_W'(urand(64));
  endtask

  // phases
  task automatic phase_latency();
    int unsigned hs;
    set_knobs(0, 100);
    narrow_strobes = 0;
    merge_pct = 0;
    scrub_pct = 0;
    queue_read(make_ax(16'h1, 40'h0000_0000, 0, 6, AXI_BURST_INCR));
    drain("latency");
    hs = last_ar_hs;
    if (last_rob_hs != hs + 1)
      tb_error($sformatf("allocation %0d cycles after AR", last_rob_hs - hs));
    if (last_rd_ins != hs + 2) tb_error($sformatf("insert %0d cycles after AR", last_rd_ins - hs));

    rd_ins_count = 0;
    queue_read(make_ax(16'h2, 40'h0000_1000, 63, 6, AXI_BURST_INCR));
    drain("read stream");
    if (rd_ins_count != 64 || last_rd_ins - first_rd_ins != 63) begin
      tb_error(
          $sformatf(
          "read stream took %0d cycles for %0d lines", last_rd_ins - first_rd_ins + 1, rd_ins_count
          ));
    end

    queue_write(make_ax(16'h4, 40'h0000_0040, 0, 6, AXI_BURST_INCR));
    drain("write latency");
    if (last_b_hs != last_aw_hs + 5)
      tb_error($sformatf("B %0d cycles after AW", last_b_hs - last_aw_hs));

    w_beat_count = 0;
    queue_write(make_ax(16'h3, 40'h0000_2000, 63, 6, AXI_BURST_INCR));
    drain("write stream");
    if (w_beat_count != 64 || last_w_beat - first_w_beat != 63) begin
      tb_error(
          $sformatf(
          "write stream took %0d cycles for %0d beats", last_w_beat - first_w_beat + 1, w_beat_count
          ));
    end
  endtask

  task automatic phase_directed();
    set_knobs(20, 70);
    narrow_strobes = 1;
    merge_pct = 50;
    scrub_pct = 5;
    for (int size = 0; size <= 6; size++) begin
      for (int len = 0; len < 16; len++) begin
        logic [AXI_ADDR_W-1:0] base;
        base = AXI_ADDR_W'(urand(1 << 16)) << 12;
        queue_read(make_ax(16'(len), base + 40'(urand(64)), len, size, AXI_BURST_FIXED));
        queue_write(make_ax(16'(len), base + 40'(urand(64)), len, size, AXI_BURST_FIXED));
        queue_read(make_ax(16'(len), base + 40'(urand(64)), len, size, AXI_BURST_INCR));
        queue_write(make_ax(16'(len), base + 40'(urand(64)), len, size, AXI_BURST_INCR));
        if (len == 1 || len == 3 || len == 7 || len == 15) begin
          logic [AXI_ADDR_W-1:0] wrap_addr;
          wrap_addr = (base + 40'(urand(1024))) & ~AXI_ADDR_W'((1 << size) - 1);
          queue_read(make_ax(16'(len), wrap_addr, len, size, AXI_BURST_WRAP));
          queue_write(make_ax(16'(len), wrap_addr, len, size, AXI_BURST_WRAP));
        end
      end
    end
    queue_read(make_ax(16'h7, 40'h0000_5000, 255, 4, AXI_BURST_INCR));
    queue_write(make_ax(16'h7, 40'h0000_1000, 255, 4, AXI_BURST_INCR));
    queue_read(make_ax(16'h8, 40'h0000_3000, 255, 3, AXI_BURST_INCR));
    drain("directed bursts");
    merge_pct = 0;
    scrub_pct = 0;
  endtask

  task automatic phase_errors();
    logic [LINE_ADDR_W-1:0] used;
    used = map_used(cfg_map);
    set_knobs(10, 80);
    // lines in the reserved slots of one row, then bits the map does not use
    for (int s = 24; s < 32; s++) begin
      logic [LINE_ADDR_W-1:0] la;
      la = '0;
      for (int i = 0; i < SLOT_W; i++) la[cfg_map.slot_sel[i]] = s[i];
      queue_read(make_ax(16'h10, {la, 6'h0}, 0, 6, AXI_BURST_INCR));
      queue_write(make_ax(16'h11, {la, 6'h0}, 0, 6, AXI_BURST_INCR));
    end
    for (int i = 0; i < LINE_ADDR_W; i++) begin
      if (!used[i]) begin
        logic [LINE_ADDR_W-1:0] la;
        la = LINE_ADDR_W'(1) << i;
        queue_read(make_ax(16'h12, {la, 6'h0}, 0, 6, AXI_BURST_INCR));
        queue_write(make_ax(16'h13, {la, 6'h0}, 1, 6, AXI_BURST_INCR));
      end
    end
    // bursts whose lines are partly dropped, in either order
    for (int tries = 0, found = 0; tries < 2000 && found < 8; tries++) begin
      logic [LINE_ADDR_W-1:0] la;
      for (int i = 0; i < LINE_ADDR_W; i++) la[i] = 1'($urandom_range(0, 1));
      la &= used | LINE_ADDR_W'(6'h3f);
      if (la[5:0] != 6'h3f && ref_map(
              la, cfg_map
          ).decerr != ref_map(
              la + 1'b1, cfg_map
          ).decerr) begin
        queue_write(make_ax(16'h14, {la, 6'h0}, 1, 6, AXI_BURST_INCR));
        queue_read(make_ax(16'h15, {la, 6'h0}, 1, 6, AXI_BURST_INCR));
        found++;
      end
    end
    drain("holes and range");
  endtask

  task automatic phase_random(input string name, input int unsigned count);
    for (int i = 0; i < int'(count); i++) begin
      if (i % 50 == 0) begin
        set_knobs(urand(60), 30 + urand(71));
        rob_hold_max   = chance(20) ? 200 : 20;
        free_hold_max  = urand(40);
        narrow_strobes = chance(70);
        merge_pct      = urand(80);
        scrub_pct      = urand(10);
        unstrobed_pct  = chance(50) ? urand(30) : 0;
        hold_rate      = chance(50) ? urand(20) : 0;
        hold_len_max   = chance(30) ? 1500 : 200;
      end
      if (chance(50)) queue_read(rand_burst(5));
      else queue_write(rand_burst(5));
    end
    hold_rate = 0;
    drain(name);
    rob_hold_max  = 20;
    free_hold_max = 10;
    merge_pct     = 0;
    scrub_pct     = 0;
    unstrobed_pct = 0;
  endtask

  // Lines without strobes give their slots back at once: with the queue holding every
  // slot it took, they still complete and answer B in AW order per ID, mixed with full and
  // partial lines in one burst.
  task automatic phase_empty_lines();
    int unsigned writes_before;
    int unsigned empty_before;
    int unsigned queued_lines;
    set_knobs(0, 100);
    writes_before = wr_ins_count;
    empty_before = empty_lines;
    narrow_strobes = 0;
    hold_frees = 1;
    for (int i = 0; i < WDB_DEPTH - 4; i++) begin
      queue_write(make_ax(16'(i), 40'(i) << 6, 0, 6, AXI_BURST_INCR));
    end
    unstrobed_pct = 100;
    for (int i = 0; i < 3 * WDB_DEPTH; i++) begin
      queue_write(make_ax(
                  16'(urand(8)), 40'(urand(1 << 16)) << 9, urand(4), 6 - urand(2), AXI_BURST_INCR));
    end
    for (int n = 0; n < 5000 && (exp_b.size() != 0 || w_q.size() != 0); n++) @(posedge clk);
    if (exp_b.size() != 0 || aw_q.size() != 0 || w_q.size() != 0) begin
      tb_error($sformatf("%0d empty bursts stuck behind a nearly full buffer", exp_b.size()));
    end
    if (wr_ins_count - writes_before != WDB_DEPTH - 4) tb_error("an empty line was queued");

    // a burst of full, partial and empty lines: the strobed three keep three of the last
    // four slots, and the empty ones pass through the fourth
    narrow_strobes     = 1;
    use_unstrobed_mask = 1;
    unstrobed_mask     = 32'b1110_0110;
    queued_lines       = wr_lines_total;
    queue_write(make_ax(16'h7, 40'(urand(1 << 16)) << 9, 7, 6, AXI_BURST_INCR));
    repeat (400) @(posedge clk);
    if (wr_lines_total - queued_lines != 3 || exp_b.size() != 0 || w_q.size() != 0) begin
      tb_error($sformatf(
               "burst of %0d strobed lines, %0d B and %0d beats left with four free slots",
               wr_lines_total - queued_lines,
               exp_b.size(),
               w_q.size()
               ));
    end
    if (wr_ins_count - writes_before != WDB_DEPTH - 1) begin
      tb_error("strobed lines of the burst not queued");
    end
    use_unstrobed_mask = 0;
    unstrobed_pct = 0;
    hold_frees = 0;
    foreach (held_free[i]) free_q[i%NUM_PC].push_back('{cycle + urand(20), held_free[i].slot});
    held_free.delete();
    drain("lines without strobes");
    if (empty_lines - empty_before < 3 * WDB_DEPTH) tb_error("too few lines without strobes");
  endtask

  task automatic phase_full_buffer();
    int unsigned reads_before;
    int unsigned writes_before;
    logic [LINE_ADDR_W-1:0] hole;
    set_knobs(0, 100);
    writes_before = wr_ins_count;
    narrow_strobes = 0;
    hold_frees = 1;
    for (int i = 0; i < 64; i++) begin
      queue_write(make_ax(16'(i), 40'(i) << 6, 0, 6, AXI_BURST_INCR));
    end
    // a dropped line needs no slot, so its W and B pass a full buffer
    hole = '0;
    for (int i = 0; i < SLOT_W; i++) hole[cfg_map.slot_sel[i]] = 1'b1;
    queue_write(make_ax(16'h40, {hole, 6'h0}, 0, 6, AXI_BURST_INCR));
    for (int i = 64; i < 72; i++) begin
      queue_write(make_ax(16'(i), 40'(i) << 6, 0, 6, AXI_BURST_INCR));
    end
    repeat (200) @(posedge clk);
    if (exp_b.size() != 8)
      tb_error($sformatf("%0d responses missing with a full buffer", exp_b.size()));
    if (wr_ins_count - writes_before != WDB_DEPTH) begin
      tb_error($sformatf(
               "%0d write lines queued with %0d slots", wr_ins_count - writes_before, WDB_DEPTH));
    end
    if (wready || w_q.size() != 8) tb_error("W was not held with the write buffer full");
    reads_before = rd_ins_count;
    for (int i = 0; i < 16; i++) queue_read(make_ax(16'h20, 40'(i) << 8, 1, 6, AXI_BURST_INCR));
    repeat (100) @(posedge clk);
    if (rd_ins_count != reads_before + 32 || exp_rob.size() != 0) begin
      tb_error("reads were blocked by a full write buffer");
    end
    if (wr_ins_count - writes_before != WDB_DEPTH)
      tb_error("write lines went on without free slots");
    hold_frees = 0;
    foreach (held_free[i]) free_q[i%NUM_PC].push_back('{cycle + urand(20), held_free[i].slot});
    held_free.delete();
    drain("full write buffer");
  endtask

  // Merges of both pseudo channels pile up and are then let go together, so
  // they meet in the arbitration while W waits behind them.
  task automatic phase_merges();
    int unsigned taken_before;
    set_knobs(0, 100);
    narrow_strobes = 1;
    merge_pct = 100;
    scrub_pct = 20;
    for (int round = 0; round < 4; round++) begin
      merge_hold = 1;
      for (int i = 0; i < 24; i++)
      queue_write(make_ax(16'h60, 40'(urand(1 << 20)) << 6, 0, 6, AXI_BURST_INCR));
      repeat (80) @(posedge clk);
      taken_before = merges_done;
      if (merge_q[0].size() == 0 || merge_q[1].size() == 0)
        tb_error("no merges waiting on a channel");
      for (int i = 0; i < 8; i++)
      queue_write(make_ax(16'h61, 40'(urand(1 << 20)) << 6, 0, 6, AXI_BURST_INCR));
      merge_hold = 0;
      drain("merges");
      if (merges_done == taken_before) tb_error("held merges never taken");
    end
    merge_pct = 0;
    scrub_pct = 0;
  endtask

  task automatic phase_copy_engine();
    int unsigned reads_before;
    set_knobs(10, 90);
    narrow_strobes = 1;
    for (int round = 0; round < 8; round++) begin
      w_hold = 1;
      reads_before = rd_ins_count;
      queue_write(make_ax(16'h30, 40'h0001_0000 + 40'(round) * 40'h400, 3, 6, AXI_BURST_INCR));
      while (aw_q.size() != 0) @(posedge clk);
      queue_read(make_ax(16'h31, 40'h0002_0000 + 40'(round) * 40'h400, 3, 6, AXI_BURST_INCR));
      repeat (60) @(posedge clk);
      if (rd_ins_count != reads_before + 4) tb_error("reads waited for withheld W data");
      w_hold = 0;
      drain("copy engine");
    end
  endtask


  // a mapped line on one pseudo channel, away from the holes
  function automatic logic [LINE_ADDR_W-1:0] line_on(int unsigned pc);
    logic [LINE_ADDR_W-1:0] la;
    do begin
      for (int i = 0; i < LINE_ADDR_W; i++) la[i] = 1'($urandom_range(0, 1));
      la &= map_used(cfg_map);
      la[cfg_map.pc_sel] = 1'(pc);
    end while (ref_map(
        la, cfg_map
    ).decerr);
    return la;
  endfunction

  // a burst of the given lines that stays on one page
  function automatic logic [LINE_ADDR_W-1:0] burst_on(int unsigned pc, int unsigned lines);
    logic [LINE_ADDR_W-1:0] la;
    do la = line_on(pc); while (int'(la[5:0]) + int'(lines) > 64);
    return la;
  endfunction

  // the pseudo channel moves to line-address bit 6, so that a page stays on one channel
  function automatic cfg_map_t map_page_per_channel(cfg_map_t m);
    cfg_map_t r;
    r = m;
    for (int i = 0; i < MAX_BANK_W; i++)
    if (r.bank_sel[i] == MAP_SEL_W'(6)) r.bank_sel[i] = m.pc_sel;
    for (int i = 0; i < MAX_ROW_W; i++) if (r.row_sel[i] == MAP_SEL_W'(6)) r.row_sel[i] = m.pc_sel;
    for (int i = 0; i < SLOT_W; i++) if (r.slot_sel[i] == MAP_SEL_W'(6)) r.slot_sel[i] = m.pc_sel;
    r.pc_sel = MAP_SEL_W'(6);
    return r;
  endfunction

  // One pseudo channel's queue refuses every insert for a long time. It
  // first receives what it can absorb, then lines for the other channel
  // must pass at one per cycle, reads first and then writes.
  task automatic phase_channel_hold();
    int unsigned busy;
    int unsigned rd_held;
    int unsigned wr_held;
    int unsigned rd_other;
    int unsigned wr_other;
    int unsigned start;
    int unsigned b_left;
    int unsigned mapped;
    logic [LINE_ADDR_W-1:0] base;
    cfg_map_t map_before;
    set_knobs(0, 100);
    narrow_strobes = 0;
    map_before = cfg_map;
    cfg_map = map_page_per_channel(cfg_map);
    for (int held = 0; held < NUM_PC; held++) begin
      busy = 1 - held;
      start = cycle;
      hold_pc[held] = 1;
      rd_held = rd_ins_pc[held];
      wr_held = wr_ins_pc[held];
      for (int i = 0; i < HELD_READS; i++)
      queue_read(make_ax(16'h40, {line_on(held), 6'h0}, 0, 6, AXI_BURST_INCR));
      for (int i = 0; i < HELD_WRITES; i++)
      queue_write(make_ax(16'h41, {line_on(held), 6'h0}, 0, 6, AXI_BURST_INCR));
      repeat (40) @(posedge clk);

      rd_other = rd_ins_pc[busy];
      first_ins_pc[busy] = 0;
      mapped = 0;
      for (int i = 0; i < 8; i++) begin
        base = burst_on(busy, 8);
        for (int n = 0; n < 8; n++) if (!ref_map(base + LINE_ADDR_W'(n), cfg_map).decerr) mapped++;
        queue_read(make_ax(16'(i), {base, 6'h0}, 7, 6, AXI_BURST_INCR));
      end
      for (
          int n = 0;
          n < 1000 && (ar_q.size() != 0 || exp_rob.size() != 0 || exp_rd_ins[busy].size() != 0);
          n++
      ) begin
        @(posedge clk);
      end
      if (rd_ins_pc[busy] - rd_other != mapped ||
          last_ins_pc[busy] - first_ins_pc[busy] > 64 + 2) begin
        tb_error($sformatf(
                 "pc %0d took %0d cycles for %0d reads with pc %0d held",
                 busy,
                 last_ins_pc[busy] - first_ins_pc[busy] + 1,
                 rd_ins_pc[busy] - rd_other,
                 held
                 ));
      end

      wr_other = wr_ins_pc[busy];
      first_ins_pc[busy] = 0;
      mapped = 0;
      for (int i = 0; i < 8; i++) begin
        base = burst_on(busy, 8);
        for (int n = 0; n < 8; n++) if (!ref_map(base + LINE_ADDR_W'(n), cfg_map).decerr) mapped++;
        queue_write(make_ax(16'(i), {base, 6'h0}, 7, 6, AXI_BURST_INCR));
      end
      for (
          int n = 0;
          n < 1000 && (aw_q.size() != 0 || w_q.size() != 0 || exp_wr[busy].size() != 0);
          n++
      ) begin
        @(posedge clk);
      end
      if (wr_ins_pc[busy] - wr_other != mapped ||
          last_ins_pc[busy] - first_ins_pc[busy] > 64 + 2) begin
        tb_error($sformatf(
                 "pc %0d took %0d cycles for %0d writes with pc %0d held",
                 busy,
                 last_ins_pc[busy] - first_ins_pc[busy] + 1,
                 wr_ins_pc[busy] - wr_other,
                 held
                 ));
      end

      // only the held writes' own ID waits for B
      while (cycle - start < HOLD_CYCLES) @(posedge clk);
      if (rd_ins_pc[held] != rd_held || wr_ins_pc[held] != wr_held) begin
        tb_error($sformatf("pc %0d inserted while held", held));
      end
      b_left = exp_b.size();
      if (b_left != HELD_WRITES) begin
        tb_error($sformatf(
                 "%0d responses left behind the held writes, expected %0d", b_left, HELD_WRITES));
      end
      hold_pc[held] = 0;
      drain("channel hold");
    end
    cfg_map = map_before;
  endtask

  // With one channel held, a burst whose lines alternate between the
  // channels passes the other channel's lines up to the held channel's
  // line after those it absorbs, and no further.
  task automatic phase_hold_bound();
    logic [LINE_ADDR_W-1:0] base;
    int unsigned expect_other;
    int unsigned seen;
    int unsigned rd_before;
    int unsigned wr_before;
    set_knobs(0, 100);
    narrow_strobes = 0;
    for (int held = 0; held < NUM_PC; held++) begin
      for (int write = 0; write < 2; write++) begin
        hold_pc[held] = 1;
        base = line_on(held);
        base[5:0] = '0;
        expect_other = 0;
        seen = 0;
        for (int n = 0; n < 64; n++) begin
          loc_t loc;
          loc = ref_map(base + LINE_ADDR_W'(n), cfg_map);
          if (int'(loc.pc) == held) begin
            if (seen == (write ? HELD_WRITES : HELD_READS)) break;
            seen++;
          end else begin
            expect_other++;
          end
        end
        rd_before = rd_ins_pc[1-held];
        wr_before = wr_ins_pc[1-held];
        if (write) queue_write(make_ax(16'h42, {base, 6'h0}, 63, 6, AXI_BURST_INCR));
        else queue_read(make_ax(16'h43, {base, 6'h0}, 63, 6, AXI_BURST_INCR));
        repeat (400) @(posedge clk);
        if (write && wr_ins_pc[1-held] - wr_before != expect_other) begin
          tb_error($sformatf(
                   "%0d writes passed a held channel, expected %0d",
                   wr_ins_pc[1-held] - wr_before,
                   expect_other
                   ));
        end
        if (!write && rd_ins_pc[1-held] - rd_before != expect_other) begin
          tb_error($sformatf(
                   "%0d reads passed a held channel, expected %0d",
                   rd_ins_pc[1-held] - rd_before,
                   expect_other
                   ));
        end
        hold_pc[held] = 0;
        drain("hold bound");
      end
    end
  endtask

  // AW against W data, in bursts of whole-line beats so that beats count
  // lines. Behind W stopped at the fifth line of a held channel, AW stops
  // once four lines wait for their data, and a burst taken below four brings
  // all of its lines. With W withheld by the master instead, AW runs on to
  // 16 open bursts.
  task automatic phase_aw_wait();
    int unsigned aw_before;
    int unsigned w_before;
    int unsigned bursts_before;
    int unsigned waiting;
    int unsigned lines;
    int unsigned held;
    set_knobs(0, 100);
    narrow_strobes = 0;
    for (int round = 0; round < 4; round++) begin
      held = round % NUM_PC;
      lines = (round < 2) ? 1 : 4;
      hold_pc[held] = 1;
      aw_before = aw_beat_count;
      w_before = w_beat_count;
      for (int i = 0; i <= HELD_WRITES; i++)
      queue_write(make_ax(16'h70, {line_on(held), 6'h0}, 0, 6, AXI_BURST_INCR));
      for (int i = 0; i < 2 * AW_WAIT_LINES; i++) begin
        queue_write(make_ax(16'h71, {burst_on(1 - held, lines), 6'h0}, lines - 1, 6, AXI_BURST_INCR
                    ));
      end
      repeat (200) @(posedge clk);
      waiting = (aw_beat_count - aw_before) - (w_beat_count - w_before);
      if (w_beat_count - w_before != HELD_WRITES || !(wvalid && !wready)) begin
        tb_error(
            $sformatf(
            "W took %0d beats before the fifth line of held pc %0d", w_beat_count - w_before, held
            ));
      end
      if (waiting < AW_WAIT_LINES || waiting > AW_WAIT_LINES + lines - 1 || !(awvalid && !awready))
      begin
        tb_error($sformatf(
                 "AW stopped with %0d lines waiting for data behind the stopped W, bursts of %0d",
                 waiting,
                 lines
                 ));
      end
      hold_pc[held] = 0;
      drain("AW behind a stopped W");

      w_hold = 1;
      bursts_before = aw_burst_count;
      for (int i = 0; i < OPEN_BURSTS + 4; i++) begin
        queue_write(
            make_ax(
            16'(i % 3), {burst_on(round % NUM_PC, lines), 6'h0}, lines - 1, 6, AXI_BURST_INCR));
      end
      repeat (100) @(posedge clk);
      if (aw_burst_count - bursts_before != OPEN_BURSTS || !(awvalid && !awready)) begin
        tb_error($sformatf(
                 "AW took %0d bursts of %0d lines ahead of W, expected %0d",
                 aw_burst_count - bursts_before,
                 lines,
                 OPEN_BURSTS
                 ));
      end
      w_hold = 0;
      drain("AW ahead of W");
    end
  endtask

  // Complete write lines pass read lines that wait for a reorder-buffer
  // entry, and their responses return.
  task automatic phase_rob_full();
    int unsigned reads_before;
    int unsigned writes_before;
    set_knobs(0, 100);
    narrow_strobes = 1;
    rob_ready_pct  = 0;
    reads_before   = rd_ins_count;
    writes_before  = wr_ins_count;
    for (int i = 0; i < 8; i++)
      queue_read(make_ax(16'h50, {burst_on(i % 2, 4), 6'h0}, 3, 6, AXI_BURST_INCR));
    repeat (20) @(posedge clk);
    for (int i = 0; i < 16; i++)
      queue_write(make_ax(16'h51, {burst_on(urand(2), 4), 6'h0}, urand(4), 6, AXI_BURST_INCR));
    for (int n = 0; n < 2000 && (exp_b.size() != 0 || w_q.size() != 0); n++) @(posedge clk);
    if (exp_b.size() != 0 || w_q.size() != 0) begin
      tb_error($sformatf("%0d write responses held behind reads without an entry", exp_b.size()));
    end
    if (rd_ins_count != reads_before || !rob_valid) tb_error("reads went on without an entry");
    if (wr_ins_count == writes_before) tb_error("no write line passed the waiting reads");
    rob_ready_pct = 100;
    drain("reorder buffer full");
  endtask

  // A read issued after the response of a write to its line is inserted
  // after that write, also while its channel is held now and then.
  task automatic phase_same_line();
    logic [LINE_ADDR_W-1:0] la;
    set_knobs(20, 60);
    narrow_strobes = 1;
    hold_rate = 200;
    hold_len_max = 60;
    for (int i = 0; i < 100; i++) begin
      la = line_on(urand(2));
      queue_write(make_ax(16'(urand(4)), {la, 6'(urand(32))}, urand(4), 3, AXI_BURST_INCR));
      if (chance(50)) queue_read(make_ax(16'(urand(4)), {la, 6'h0}, 0, 6, AXI_BURST_INCR));
      for (int n = 0; n < 2000 && exp_b.size() != 0; n++) @(posedge clk);
      if (exp_b.size() != 0) tb_error("write response missing");
      queue_read(make_ax(16'(urand(4)), {la, 6'h0}, 0, 6, AXI_BURST_INCR));
      if (chance(30)) queue_write(make_ax(16'(urand(4)), {la, 6'h0}, 0, 6, AXI_BURST_INCR));
    end
    hold_rate = 0;
    drain("same line");
  endtask

  task automatic phase_reset();
    ax_t first;
    set_knobs(0, 100);
    ins_ready_pct = 0;
    for (int i = 0; i < 12; i++) begin
      queue_write(rand_burst(0));
      queue_read(rand_burst(0));
    end
    repeat (60) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (awready || wready || arready) tb_error("ready asserted in reset");
    end
    reset_models();
    {arvalid, awvalid, wvalid} = '0;
    set_knobs(0, 100);
    first = make_ax(16'h55, 40'h0000_0080, 0, 6, AXI_BURST_INCR);
    arvalid = 1'b1;
    arid = first.id;
    araddr = first.addr;
    arlen = first.len;
    arsize = first.size;
    arburst = first.burst;
    first.seq = int'(seq_next++);
    expect_read(first);
    ar_q.push_back(first);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!arready) tb_error("AR not accepted in the first cycle after reset");
    drain("reset");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    seq_next = 0;
    rst_n = 1'b0;
    w_hold = 0;
    hold_frees = 0;
    rob_hold_max = 20;
    free_hold_max = 10;
    narrow_strobes = 0;
    merge_pct = 0;
    scrub_pct = 0;
    unstrobed_pct = 0;
    use_unstrobed_mask = 0;
    unstrobed_mask = '0;
    empty_lines = 0;
    merge_hold = 0;
    hold_rate = 0;
    hold_len_max = 0;
    holds_done = 0;
    foreach (first_ins_pc[p]) begin
      first_ins_pc[p] = 0;
      last_ins_pc[p]  = 0;
    end
    merges_done = 0;
    scrub_merges = 0;
    scrub_allocs = 0;
    poisoned_words = 0;
    dual_frees = 0;
    merge_contended = 0;
    w_held_by_merge = 0;
    set_knobs(0, 100);
    reset_models();
    cfg_map = map_default(BANK_W, ROW_BITS);
    {arvalid, awvalid, wvalid} = '0;
    $display("tb_host_port: %0d banks, %0d row bits", NUM_BANKS, ROW_BITS);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    phase_latency();
    phase_directed();
    phase_errors();
    phase_random("random traffic", RANDOM_BURSTS);
    phase_full_buffer();
    phase_empty_lines();
    phase_merges();
    phase_copy_engine();
    phase_channel_hold();
    phase_hold_bound();
    phase_aw_wait();
    phase_rob_full();
    phase_same_line();
    phase_reset();

    repeat (4) @(posedge clk);
    random_map();
    phase_errors();
    phase_random("random map", MAP_BURSTS);
    phase_channel_hold();
    phase_rob_full();

    $display("FIGURE merges %0d scrub_merges %0d scrub_slots %0d poisoned_words %0d", merges_done,
             scrub_merges, scrub_allocs, poisoned_words);
    $display("FIGURE dual_frees %0d contended_merges %0d w_held_by_merge %0d", dual_frees,
             merge_contended, w_held_by_merge);
    $display("FIGURE empty_lines %0d holds %0d", empty_lines, holds_done);
    if (merges_done < 100 || scrub_merges < 5 || scrub_allocs < 20 || poisoned_words < 20 ||
        dual_frees == 0 || merge_contended < 20 || w_held_by_merge == 0 ||
        empty_lines < 4 * WDB_DEPTH || holds_done < 20) begin
      tb_error("merge, scrub or free cases not reached");
    end
    if (errors == 0) $display("PASS tb_host_port");
    else $error("FAIL tb_host_port with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 400000);
    $error("timeout");
    $finish;
  end

endmodule
