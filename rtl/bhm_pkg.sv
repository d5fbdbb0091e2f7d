package bhm_pkg;

  // channel and device geometry
  localparam int unsigned NUM_PC = 2;
  localparam int unsigned MAX_BANKS = 32;
  localparam int unsigned MAX_BANK_W = 5;
  localparam int unsigned MAX_ROW_W = 16;
  localparam int unsigned BANKS_PER_GROUP = 4;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned DATA_SLOTS = 28;
  localparam int unsigned COL_W = 6;
  localparam int unsigned CHECK_COL_BASE = 56;
  localparam int unsigned WORDS_PER_LINE = 8;

  localparam int unsigned BURST_W = 256;
  localparam int unsigned BURST_BYTES = BURST_W / 8;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_BYTES = LINE_W / 8;

  // host port
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 16;
  localparam int unsigned AXI_DATA_W = LINE_W;
  localparam int unsigned AXI_STRB_W = LINE_BYTES;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned MAP_SEL_W = 6;

  localparam int unsigned ROB_DEPTH = 128;
  localparam int unsigned ROB_IDX_W = 7;
  localparam int unsigned WDB_DEPTH = 64;
  localparam int unsigned WDB_IDX_W = 6;

  // transaction queue
  localparam int unsigned MAX_QUEUE_DEPTH = 64;
  localparam int unsigned INT_ENTRIES = 8;
  localparam int unsigned QIDX_W = 7;

  // queue entries, host pool first and the internal pool on top
  localparam int unsigned MAX_ENTRIES = MAX_QUEUE_DEPTH + INT_ENTRIES;

  // inline ECC and the check-burst cache
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BURST = 4;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned CBC_ENTRIES = 16;
  localparam int unsigned CBC_IDX_W = 4;
  localparam logic [CHECK_W-1:0] CHECK_POISON = 8'hFF;

  typedef enum logic [2:0] {
    ENTRY_READ     = 3'd0,
    ENTRY_WRITE    = 3'd1,
    ENTRY_RMW      = 3'd2,
    ENTRY_CHECK_WB = 3'd3,
    ENTRY_SCRUB    = 3'd4
  } entry_type_e;

  // next column command of an entry
  typedef enum logic [1:0] {
    BURST_CHECK = 2'd0,
    BURST_DATA0 = 2'd1,
    BURST_DATA1 = 2'd2,
    BURST_DONE  = 2'd3
  } burst_phase_e;

  typedef enum logic [1:0] {
    RMW_NONE  = 2'd0,
    RMW_READ  = 2'd1,
    RMW_MERGE = 2'd2,
    RMW_WRITE = 2'd3
  } rmw_state_e;

  // queue entry as the scheduler sees it
  typedef struct packed {
    entry_type_e           etype;
    logic                  write;
    logic                  full;
    logic                  retried;
    logic                  fwd;
    logic                  ready;
    logic                  row_hit;
    logic                  starving;
    logic                  check_shared;
    burst_phase_e          phase;
    rmw_state_e            rmw;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
    logic [ROB_IDX_W-1:0]  rob_idx;
    logic [WDB_IDX_W-1:0]  wdb_idx;
  } txq_entry_t;

  // registers and PHY
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned PAR_LAT_MAX = 8;
  localparam int unsigned INIT_STEPS = 16;
  localparam int unsigned FWD_CREDITS = 4;

  // a command reaches the PHY pins this many cycles after the cycle it is chosen in
  localparam int unsigned PHY_PORT_LATENCY = 3;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  // command records on the PHY port
  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PREA  = 4'd3,
    ROW_REF   = 4'd4,
    ROW_REFPB = 4'd5,
    ROW_MRS   = 4'd6,
    ROW_PDE   = 4'd7,
    ROW_PDX   = 4'd8,
    ROW_SRE   = 4'd9,
    ROW_SRX   = 4'd10
  } row_op_e;

  // COL_FWD is internal: a forwarded read burst that takes the column slot
  // and never reaches the PHY port
  typedef enum logic [2:0] {
    COL_NOP = 3'd0,
    COL_RD  = 3'd1,
    COL_RDA = 3'd2,
    COL_WR  = 3'd3,
    COL_WRA = 3'd4,
    COL_FWD = 3'd5
  } col_op_e;

  // for ROW_MRS the mode register number is in bank[3:0] and its value in row[7:0]
  typedef struct packed {
    row_op_e               op;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic                  par;
  } row_cmd_t;

  typedef struct packed {
    col_op_e               op;
    logic [MAX_BANK_W-1:0] bank;
    logic [COL_W-1:0]      col;
    logic                  par;
  } col_cmd_t;

  // line request from the host port to a pseudo channel queue
  typedef struct packed {
    logic                      write;
    logic [WORDS_PER_LINE-1:0] word_full;
    logic [WORDS_PER_LINE-1:0] word_part;
    logic [MAX_BANK_W-1:0]     bank;
    logic [MAX_ROW_W-1:0]      row;
    logic [SLOT_W-1:0]         slot;
    logic [ROB_IDX_W-1:0]      rob_idx;
    logic [WDB_IDX_W-1:0]      wdb_idx;
  } line_req_t;

  // column command chosen by the scheduler, with what the PHY port needs
  // first marks the burst that picks the entry, check a burst of the check
  // column (a fill RD or a write-back WR), alloc a pick that takes a new cache
  // entry, retry the second read after an uncorrectable result
  typedef struct packed {
    col_op_e               op;
    logic [MAX_BANK_W-1:0] bank;
    logic [COL_W-1:0]      col;
    logic [QIDX_W-1:0]     qidx;
    logic [ROB_IDX_W-1:0]  rob_idx;
    logic [WDB_IDX_W-1:0]  wdb_idx;
    logic                  half;
    logic                  last;
    logic                  first;
    logic                  check;
    logic                  alloc;
    logic                  retry;
    entry_type_e           etype;
    logic [CBC_IDX_W-1:0]  cidx;
    logic [MAX_ROW_W-1:0]  row;
  } col_issue_t;

  // read-return tag, one per RD or FWD burst, in command order
  typedef struct packed {
    logic                  fwd;
    logic                  check;
    logic                  retry;
    entry_type_e           etype;
    logic [QIDX_W-1:0]     qidx;
    logic [ROB_IDX_W-1:0]  rob_idx;
    logic [WDB_IDX_W-1:0]  wdb_idx;
    logic [CBC_IDX_W-1:0]  cidx;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
    logic                  half;
  } rd_tag_t;

  // outcome of a line's decode, for its queue entry
  typedef enum logic [1:0] {
    RD_FINAL = 2'd0,
    RD_RETRY = 2'd1,
    RD_MERGE = 2'd2
  } rd_result_e;

  // corrected old line of a read-modify-write or scrub entry, merged into its
  // write-buffer slot under the bytes without a strobe
  typedef struct packed {
    logic [QIDX_W-1:0]         qidx;
    logic                      scrub;
    logic [WDB_IDX_W-1:0]      wdb_idx;
    logic [WORDS_PER_LINE-1:0] poison;
    logic [LINE_W-1:0]         data;
  } merge_req_t;

  // internal queue entry: a check-burst write-back or a scrub line
  typedef struct packed {
    entry_type_e           etype;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
    logic [WDB_IDX_W-1:0]  wdb_idx;
  } int_req_t;

  // result of one line's final decode
  typedef struct packed {
    logic                  ce;
    logic                  ue;
    logic [2:0]            ce_word;
    logic [CHECK_W-1:0]    ce_synd;
    logic [2:0]            ue_word;
    logic [CHECK_W-1:0]    ue_synd;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
  } ecc_event_t;

  typedef struct packed {
    logic                  valid;
    logic                  pc;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
    logic [2:0]            word;
    logic [CHECK_W-1:0]    synd;
  } err_record_t;

  typedef struct packed {
    logic [15:0] ce_count;
    logic [15:0] ue_count;
    err_record_t ce_first;
    err_record_t ce_last;
    err_record_t ue_first;
    err_record_t ue_last;
    err_record_t bucket_row;
  } err_status_t;

  typedef struct packed {
    logic [7:0]  threshold;
    logic [31:0] leak;
  } cfg_errlog_t;

  typedef struct packed {
    logic        enable;
    logic [31:0] interval;
  } cfg_scrub_t;

  localparam cfg_errlog_t ERRLOG_DEFAULT = '{threshold: 8'd8, leak: 32'd400000000};
  localparam cfg_scrub_t SCRUB_DEFAULT = '{enable: 1'b0, interval: 32'd1024};

  // decoded line to the reorder buffer
  typedef struct packed {
    logic [ROB_IDX_W-1:0] rob_idx;
    logic                 poison;
    logic [LINE_W-1:0]    data;
  } rob_line_t;

  // timing set, in controller cycles
  typedef struct packed {
    logic [7:0]  trcd;
    logic [7:0]  trp;
    logic [7:0]  tras;
    logic [7:0]  trc;
    logic [7:0]  trrd_l;
    logic [7:0]  trrd_s;
    logic [7:0]  tfaw;
    logic [7:0]  twtr;
    logic [7:0]  twr;
    logic [7:0]  trtp;
    logic [7:0]  tccd_l;
    logic [7:0]  tccd_s;
    logic [7:0]  trtw;
    logic [7:0]  rl;
    logic [7:0]  wl;
    logic [7:0]  tmrd;
    logic [9:0]  trfc;
    logic [9:0]  trfcpb;
    logic [15:0] trefi;
    logic [7:0]  txp;
    logic [9:0]  txs;
    logic [7:0]  tpd;
    logic [7:0]  tcksre;
  } cfg_timing_t;

  localparam cfg_timing_t TIMING_DEFAULT = '{
      trcd: 8'd12,
      trp: 8'd8,
      tras: 8'd17,
      trc: 8'd24,
      trrd_l: 8'd4,
      trrd_s: 8'd4,
      tfaw: 8'd20,
      twtr: 8'd4,
      twr: 8'd8,
      trtp: 8'd3,
      tccd_l: 8'd1,
      tccd_s: 8'd1,
      trtw: 8'd7,
      rl: 8'd8,
      wl: 8'd3,
      tmrd: 8'd4,
      trfc: 10'd72,
      trfcpb: 10'd36,
      trefi: 16'd1562,
      txp: 8'd3,
      txs: 10'd76,
      tpd: 8'd2,
      tcksre: 8'd2
  };

  // address map: select registers name the line-address bit of each field bit
  typedef struct packed {
    logic [MAP_SEL_W-1:0]                 pc_sel;
    logic [MAX_BANK_W-1:0][MAP_SEL_W-1:0] bank_sel;
    logic [MAX_ROW_W-1:0][MAP_SEL_W-1:0]  row_sel;
    logic [SLOT_W-1:0][MAP_SEL_W-1:0]     slot_sel;
    logic [MAX_BANK_W-1:0][MAX_ROW_W-1:0] bank_xor;
  } cfg_map_t;

  typedef struct packed {
    logic        per_bank;
    logic [3:0]  postpone_max;
    logic [3:0]  pullin_max;
    logic [15:0] temp_stable;
    logic [15:0] busy_limit;
  } cfg_refresh_t;

  typedef struct packed {
    logic [6:0]  wr_high;
    logic [6:0]  wr_low;
    logic [5:0]  min_batch;
    logic [11:0] age_cap;
    logic [9:0]  idle_min;
    logic [9:0]  idle_max;
    logic        auto_pre;
  } cfg_sched_t;

  typedef enum logic [1:0] {
    INIT_MRS  = 2'd0,
    INIT_PREA = 2'd1,
    INIT_REF  = 2'd2,
    INIT_WAIT = 2'd3
  } init_op_e;

  typedef struct packed {
    init_op_e op;
    logic [3:0] mr;
    logic [7:0] value;
    logic [15:0] wait_cycles;
  } init_step_t;

  typedef struct packed {
    logic [4:0]                  step_count;
    init_step_t [INIT_STEPS-1:0] steps;
  } cfg_init_t;

  // refresh engine status, per pseudo channel
  typedef struct packed {
    logic [4:0]  owed;
    logic [4:0]  pulled_in;
    logic [2:0]  rate_shift;
    logic [15:0] busy_ext_count;
    logic [15:0] busy_ext_max;
    logic [15:0] busy_timeout_count;
    logic [31:0] ref_count;
  } ref_status_t;

  // event counters, per pseudo channel
  typedef struct packed {
    logic [31:0] act_count;
    logic [31:0] rd_count;
    logic [31:0] wr_count;
    logic [15:0] par_err_count;
    logic [15:0] stray_rd_count;
    logic [15:0] replay_count;
  } pc_stats_t;

  // check-burst cache counters, per pseudo channel
  typedef struct packed {
    logic [31:0] hit_count;
    logic [31:0] miss_count;
    logic [31:0] fill_count;
    logic [31:0] wb_count;
  } cbc_stats_t;


  // reset map: line address bit 0 selects the pseudo channel, bits 2:1 the
  // low slot bits, then bank, then row, and the high slot bits on top so the
  // holes form the top eighth of the space
  function automatic cfg_map_t map_default(int unsigned bank_w, int unsigned row_bits);
    cfg_map_t map;
    map = '0;
    map.pc_sel = MAP_SEL_W'(0);
    map.slot_sel[0] = MAP_SEL_W'(1);
    map.slot_sel[1] = MAP_SEL_W'(2);
    for (int unsigned i = 0; i < MAX_BANK_W; i++) begin
      if (i < bank_w) map.bank_sel[i] = MAP_SEL_W'(3 + i);
    end
    for (int unsigned i = 0; i < MAX_ROW_W; i++) begin
      if (i < row_bits) map.row_sel[i] = MAP_SEL_W'(3 + bank_w + i);
    end
    for (int unsigned i = 2; i < SLOT_W; i++) begin
      map.slot_sel[i] = MAP_SEL_W'(3 + bank_w + row_bits + i - 2);
    end
    return map;
  endfunction

  function automatic cfg_init_t init_default();
    cfg_init_t init;
    init = '0;
    init.step_count = 5'd4;
    for (int unsigned i = 0; i < INIT_STEPS; i++) init.steps[i].op = INIT_WAIT;
    init.steps[0].op = INIT_PREA;
    init.steps[1].op = INIT_REF;
    init.steps[2].op = INIT_REF;
    init.steps[3].wait_cycles = 16'd16;
    return init;
  endfunction

  localparam cfg_refresh_t REFRESH_DEFAULT = '{
      per_bank: 1'b1,
      postpone_max: 4'd8,
      pullin_max: 4'd8,
      temp_stable: 16'd400,
      busy_limit: 16'd400
  };

  localparam cfg_sched_t SCHED_DEFAULT = '{
      wr_high: 7'd24,
      wr_low: 7'd8,
      min_batch: 6'd8,
      age_cap: 12'd512,
      idle_min: 10'd8,
      idle_max: 10'd256,
      auto_pre: 1'b1
  };

  // retention
  localparam int unsigned DLQ_DEPTH = 64;
  localparam int unsigned DLQ_COUNT_W = 7;
  localparam int unsigned RET_TIME_W = 24;
  localparam int unsigned WRT_DEPTH = 8192;
  localparam int unsigned WRT_IDX_W = 13;
  localparam int unsigned WHEEL_SLOTS = 2048;
  localparam int unsigned WHEEL_SLOT_W = 11;
  localparam int unsigned SB_NIBBLES = 12;

  // mode register of the base die that selects its retention method
  localparam logic [3:0] RET_MR = 4'd15;

  typedef enum logic [1:0] {
    RET_NONE  = 2'd0,
    RET_BUSY  = 2'd1,
    RET_MSG   = 2'd2,
    RET_TABLE = 2'd3
  } ret_mode_e;

  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_CRC      = 3'd1,
    CAUSE_SEQ_GAP  = 3'd2,
    CAUSE_OVERFLOW = 3'd3,
    CAUSE_MISSED   = 3'd4,
    CAUSE_BUSY     = 3'd5
  } ret_cause_e;

  typedef struct packed {
    ret_mode_e             mode;
    logic [RET_TIME_W-1:0] window;
    logic [RET_TIME_W-1:0] urgent;
    logic [7:0]            exit_sweeps;
    logic [RET_TIME_W-1:0] slot_period;
    logic [15:0]           sweep_intervals;
    logic [WRT_IDX_W:0]    table_len;
  } cfg_ret_t;

  localparam cfg_ret_t RET_DEFAULT = '{
      mode: RET_NONE,
      window: 24'd25000,
      urgent: 24'd6250,
      exit_sweeps: 8'd2,
      slot_period: 24'd1562,
      sweep_intervals: 16'd8192,
      table_len: '0
  };

  // a weak row to refresh, as a frame or a table entry names it
  typedef struct packed {
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
  } weak_row_t;

  // weak-row table entry, 39 bits
  typedef struct packed {
    logic [5:0]              reserved;
    logic                    pc;
    logic [MAX_BANK_W-1:0]   bank;
    logic [MAX_ROW_W-1:0]    row;
    logic [WHEEL_SLOT_W-1:0] slot;
  } wrt_entry_t;

  typedef struct packed {
    logic        fallback;
    ret_mode_e   mode;
    logic        changing;
    ret_cause_e  first_cause;
    logic [15:0] crc_count;
    logic [15:0] seq_gap_count;
    logic [15:0] overflow_count;
    logic [15:0] missed_count;
    logic [15:0] busy_timeout_count;
    logic [15:0] stray_frame_count;
  } ret_status_t;

  // deadline queue status, per pseudo channel
  typedef struct packed {
    logic [DLQ_COUNT_W-1:0] count;
    logic [DLQ_COUNT_W-1:0] peak;
  } dlq_status_t;

  // power and updates
  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_PD     = 2'd1,
    PWR_SR     = 2'd2
  } pwr_state_e;

  typedef struct packed {
    logic        pd_enable;
    logic        sr_enable;
    logic [15:0] pd_idle;
    logic [31:0] sr_idle;
    logic [15:0] upd_window;
    logic [31:0] upd_interval;
  } cfg_power_t;

  localparam cfg_power_t POWER_DEFAULT = '{
      pd_enable: 1'b0,
      sr_enable: 1'b0,
      pd_idle: 16'd64,
      sr_idle: 32'd400000,
      upd_window: 16'd400,
      upd_interval: 32'd0
  };

  // Bits above the lowest set bit, and the lowest set bit as a one-hot vector, from an OR in
  // log steps, because the borrow chain of x & -x is built as a ripple. Narrower vectors are
  // widened to call them.
  localparam int unsigned LOWEST_W = 128;

  function automatic logic [LOWEST_W-1:0] above_lowest(logic [LOWEST_W-1:0] mask);
    logic [LOWEST_W-1:0] above;
    above = mask << 1;
    for (int unsigned step = 1; step < LOWEST_W; step *= 2) above = above | (above << step);
    return above;
  endfunction

  function automatic logic [LOWEST_W-1:0] lowest_onehot(logic [LOWEST_W-1:0] mask);
    return mask & ~above_lowest(mask);
  endfunction

  function automatic logic row_parity(row_cmd_t cmd);
    return ^{cmd.op, cmd.bank, cmd.row};
  endfunction

  function automatic logic col_parity(col_cmd_t cmd);
    return ^{cmd.op, cmd.bank, cmd.col};
  endfunction

endpackage
