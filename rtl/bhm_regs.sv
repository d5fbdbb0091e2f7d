`include "bhm_assert.svh"

module bhm_regs
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [           2:0] apb_pprot_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [          31:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    output logic                  apb_pready_o,
    output logic [          31:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // configuration
    output cfg_timing_t               cfg_timing_o,
    output logic                      tim_commit_o,
    input  logic         [NUM_PC-1:0] tim_commit_done_i,
    output cfg_map_t                  cfg_map_o,
    output cfg_refresh_t              cfg_refresh_o,
    output cfg_sched_t                cfg_sched_o,
    output cfg_init_t                 cfg_init_o,
    output logic         [       3:0] par_lat_o,

    // status and events
    input logic                     init_done_i,
    input logic        [       1:0] temp_shift_i,
    input ref_status_t [NUM_PC-1:0] ref_status_i,
    input pc_stats_t   [NUM_PC-1:0] pc_stats_i,
    input logic        [NUM_PC-1:0] par_err_event_i,
    input logic        [NUM_PC-1:0] busy_timeout_event_i,

    // retention
    output cfg_ret_t                    cfg_ret_o,
    output logic                        ret_clear_o,
    input  ret_status_t                 ret_status_i,
    input  dlq_status_t [   NUM_PC-1:0] dlq_status_i,
    input  logic                        ret_fallback_event_i,
    output logic                        wrt_en_o,
    output logic                        wrt_we_o,
    output logic        [WRT_IDX_W-1:0] wrt_idx_o,
    output wrt_entry_t                  wrt_wdata_o,
    input  wrt_entry_t                  wrt_rdata_i,

    // power and updates
    output cfg_power_t cfg_power_o,
    input  pwr_state_e pwr_state_i,
    input  logic       upd_overrun_event_i,

    // error log and patrol scrub
    output cfg_errlog_t        cfg_errlog_o,
    output logic               err_clear_o,
    input  err_status_t        err_status_i,
    input  logic               ecc_ce_event_i,
    input  logic               ecc_ue_event_i,
    input  logic               ecc_bucket_event_i,
    output cfg_scrub_t         cfg_scrub_o,
    input  logic        [31:0] scrub_count_i,
    input  logic        [31:0] scrub_fixed_i,

    // check-burst caches
    output logic                    cbc_flush_o,
    output logic                    cbc_clear_o,
    input  logic       [NUM_PC-1:0] cbc_busy_i,
    input  cbc_stats_t [NUM_PC-1:0] cbc_stats_i,

    output logic irq_o
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned PAR_LAT_W = 4;
  localparam int unsigned STEP_COUNT_W = 5;
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned ENTRY_HIGH_W = $bits(wrt_entry_t) - DATA_W;
  localparam int unsigned COUNT_W = 16;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;

  // identification, control and interrupts
  localparam addr_t RegId = 12'h000;
  localparam addr_t RegVersion = 12'h004;
  localparam addr_t RegIrqStatus = 12'h010;
  localparam addr_t RegIrqEnable = 12'h014;
  localparam addr_t RegIrqSet = 12'h018;

  // timing shadow set
  localparam addr_t RegTim0 = 12'h040;
  localparam addr_t RegTim1 = 12'h044;
  localparam addr_t RegTim2 = 12'h048;
  localparam addr_t RegTim3 = 12'h04C;
  localparam addr_t RegTim4 = 12'h050;
  localparam addr_t RegTim5 = 12'h054;
  localparam addr_t RegTim6 = 12'h058;
  localparam addr_t RegTim7 = 12'h05C;
  localparam addr_t RegTimCommit = 12'h070;

  // refresh, the status views are decoded in bhm_regs_status
  localparam addr_t RegRefCtrl = 12'h0C0;
  localparam addr_t RegRefLimit = 12'h0C4;

  // scheduler
  localparam addr_t RegSchedWm = 12'h100;
  localparam addr_t RegSchedAge = 12'h104;
  localparam addr_t RegSchedPage = 12'h108;

  // parity and statistics
  localparam addr_t RegParCtrl = 12'h140;

  // initialization
  localparam addr_t RegInitCtrl = 12'h180;
  localparam addr_t RegInitStepBase = 12'h1C0;

  // retention
  localparam addr_t RegRetCtrl = 12'h200;
  localparam addr_t RegRetWindow = 12'h204;
  localparam addr_t RegRetUrgent = 12'h208;
  localparam addr_t RegRetExit = 12'h20C;
  localparam addr_t RegRetWheel = 12'h210;
  localparam addr_t RegRetStatus = 12'h214;
  localparam addr_t RegRetSweep = 12'h224;
  localparam addr_t RegWrAddr = 12'h230;
  localparam addr_t RegWrData0 = 12'h234;
  localparam addr_t RegWrData1 = 12'h238;
  localparam addr_t RegRetTableLen = 12'h23C;

  // power and updates, the error log and scrub registers are decoded in bhm_regs_ecc
  localparam addr_t RegPwrCtrl = 12'h2C0;
  localparam addr_t RegPwrPdIdle = 12'h2C4;
  localparam addr_t RegPwrSrIdle = 12'h2C8;
  localparam addr_t RegUpdWindow = 12'h300;
  localparam addr_t RegUpdInterval = 12'h304;
  localparam addr_t RegUpdOverrun = 12'h308;

  // initialization steps
  localparam int unsigned WordShift = $clog2(STRB_W);
  localparam int unsigned StepIdxW = $clog2(INIT_STEPS);
  localparam addr_t StepBlockBytes = addr_t'(INIT_STEPS * STRB_W);

  localparam word_t IdValue = 32'h4842_4D43;
  localparam word_t VersionValue = 32'h0000_0300;

  // interrupt sources
  localparam int unsigned IrqParErr = 0;
  localparam int unsigned IrqBusyTimeout = 2;
  localparam int unsigned IrqRetFallback = 4;
  localparam int unsigned IrqEccCe = 5;
  localparam int unsigned IrqEccUe = 6;
  localparam int unsigned IrqEccBucket = 7;
  localparam int unsigned IrqUpdOverrun = 8;

  function automatic word_t strobe_mask(logic [STRB_W-1:0] strb);
    word_t mask;
    for (int unsigned b = 0; b < STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic in_block(addr_t addr, addr_t base, addr_t bytes);
    return addr_t'(addr - base) < bytes;
  endfunction

  cfg_timing_t timing_q;
  cfg_timing_t timing_d;
  cfg_refresh_t refresh_q;
  cfg_refresh_t refresh_d;
  cfg_sched_t sched_q;
  cfg_sched_t sched_d;
  cfg_init_t init_q;
  cfg_init_t init_d;
  logic [PAR_LAT_W-1:0] par_lat_q;
  logic [PAR_LAT_W-1:0] par_lat_d;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic irq_q;
  logic commit_q;
  logic commit_d;
  logic [NUM_PC-1:0] pending_q;
  logic [NUM_PC-1:0] pending_d;
  cfg_ret_t ret_q;
  cfg_ret_t ret_d;
  logic clear_q;
  logic clear_d;
  cfg_power_t power_q;
  cfg_power_t power_d;
  logic [COUNT_W-1:0] overrun_q;

  // weak-row table window
  logic [WRT_IDX_W-1:0] index_q;
  logic [WRT_IDX_W-1:0] index_d;
  logic auto_inc_q;
  logic auto_inc_d;
  word_t data0_q;
  word_t data0_d;
  logic [ENTRY_HIGH_W-1:0] data1_q;
  logic [ENTRY_HIGH_W-1:0] data1_d;
  logic table_write_q;
  logic read_wait_q;

  logic ready_q;
  logic setup_q;
  addr_t write_addr_q;
  logic error_q;
  word_t rdata_q;
  word_t wdata_q;

  logic unused_prot;
  assign unused_prot = ^apb_pprot_i;

  // address decode and read mux
  logic  status_hit;
  word_t status_rdata;
  logic  map_hit;
  word_t map_rdata;
  logic  ecc_hit;
  word_t ecc_rdata;
  addr_t reg_addr;
  logic  aligned;
  logic  mapped;
  logic  timing_reg;
  logic  window_reg;
  word_t read_word;
  word_t write_mask;
  word_t write_word;

  assign reg_addr = {apb_paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign aligned = (apb_paddr_i[1:0] == 2'b00);
  assign write_mask = strobe_mask(apb_pstrb_i);
  assign write_word = (read_word & ~write_mask) | (apb_pwdata_i & write_mask);

  always_comb begin
    logic [StepIdxW-1:0] step;

    read_word = '0;
    mapped = 1'b1;
    timing_reg = 1'b0;
    window_reg = 1'b0;
    step = reg_addr[WordShift+:StepIdxW];

    unique case (reg_addr)
      RegId: read_word = IdValue;
      RegVersion: read_word = VersionValue;
      RegIrqStatus: read_word[IRQ_W-1:0] = irq_status_q;
      RegIrqEnable: read_word[IRQ_W-1:0] = irq_enable_q;
      RegIrqSet: read_word = '0;

      RegTim0: begin
        timing_reg = 1'b1;
        read_word  = {timing_q.trc, timing_q.tras, timing_q.trp, timing_q.trcd};
      end
      RegTim1: begin
        timing_reg = 1'b1;
        read_word  = {timing_q.twtr, timing_q.tfaw, timing_q.trrd_s, timing_q.trrd_l};
      end
      RegTim2: begin
        timing_reg = 1'b1;
        read_word  = {timing_q.tccd_s, timing_q.tccd_l, timing_q.trtp, timing_q.twr};
      end
      RegTim3: begin
        timing_reg = 1'b1;
        read_word  = {timing_q.tmrd, timing_q.wl, timing_q.rl, timing_q.trtw};
      end
      RegTim4: begin
        timing_reg = 1'b1;
        read_word[9:0] = timing_q.trfc;
        read_word[25:16] = timing_q.trfcpb;
      end
      RegTim5: begin
        timing_reg = 1'b1;
        read_word[15:0] = timing_q.trefi;
      end
      RegTim6: begin
        timing_reg = 1'b1;
        read_word[23:0] = {timing_q.tcksre, timing_q.tpd, timing_q.txp};
      end
      RegTim7: begin
        timing_reg = 1'b1;
        read_word[9:0] = timing_q.txs;
      end
      RegTimCommit: read_word[8+:NUM_PC] = pending_q;

      RegRefCtrl: begin
        read_word[0] = refresh_q.per_bank;
        read_word[11:8] = refresh_q.postpone_max;
        read_word[19:16] = refresh_q.pullin_max;
      end
      RegRefLimit: read_word = {refresh_q.busy_limit, refresh_q.temp_stable};

      RegSchedWm: begin
        read_word[6:0]   = sched_q.wr_high;
        read_word[14:8]  = sched_q.wr_low;
        read_word[21:16] = sched_q.min_batch;
      end
      RegSchedAge: read_word[11:0] = sched_q.age_cap;
      RegSchedPage: begin
        read_word[9:0] = sched_q.idle_min;
        read_word[25:16] = sched_q.idle_max;
        read_word[31] = sched_q.auto_pre;
      end

      RegParCtrl:  read_word[PAR_LAT_W-1:0] = par_lat_q;
      RegInitCtrl: read_word[STEP_COUNT_W-1:0] = init_q.step_count;

      RegRetCtrl: read_word[1:0] = ret_q.mode;
      RegRetWindow: read_word[RET_TIME_W-1:0] = ret_q.window;
      RegRetUrgent: read_word[RET_TIME_W-1:0] = ret_q.urgent;
      RegRetExit: read_word[7:0] = ret_q.exit_sweeps;
      RegRetWheel: read_word[RET_TIME_W-1:0] = ret_q.slot_period;
      RegRetSweep: read_word[15:0] = ret_q.sweep_intervals;
      RegWrAddr: begin
        window_reg = 1'b1;
        read_word[WRT_IDX_W-1:0] = index_q;
        read_word[31] = auto_inc_q;
      end
      RegWrData0: begin
        window_reg = 1'b1;
        read_word  = data0_q;
      end
      RegWrData1: begin
        window_reg = 1'b1;
        read_word[ENTRY_HIGH_W-1:0] = data1_q;
      end
      RegRetTableLen: read_word[WRT_IDX_W:0] = ret_q.table_len;

      RegPwrCtrl: read_word[1:0] = {power_q.sr_enable, power_q.pd_enable};
      RegPwrPdIdle: read_word[15:0] = power_q.pd_idle;
      RegPwrSrIdle: read_word = power_q.sr_idle;
      RegUpdWindow: read_word[15:0] = power_q.upd_window;
      RegUpdInterval: read_word = power_q.upd_interval;
      RegUpdOverrun: read_word[COUNT_W-1:0] = overrun_q;

      default: begin
        if (status_hit) begin
          read_word = status_rdata;
        end else if (map_hit) begin
          read_word = map_rdata;
        end else if (ecc_hit) begin
          read_word = ecc_rdata;
        end else if (in_block(reg_addr, RegInitStepBase, StepBlockBytes)) begin
          read_word[15:0]  = init_q.steps[step].wait_cycles;
          read_word[23:16] = init_q.steps[step].value;
          read_word[27:24] = init_q.steps[step].mr;
          read_word[29:28] = init_q.steps[step].op;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // write checks, made in the setup phase. The checked fields are merged from their own
  // registers rather than from write_word, which keeps the read mux off the error path.
  logic write_illegal;
  logic read_error;
  logic access_error;
  logic [PAR_LAT_W-1:0] par_lat_next;
  logic [STEP_COUNT_W-1:0] step_count_next;
  logic [WRT_IDX_W:0] table_len_next;

  assign par_lat_next = (par_lat_q & ~write_mask[PAR_LAT_W-1:0]) |
      (apb_pwdata_i[PAR_LAT_W-1:0] & write_mask[PAR_LAT_W-1:0]);
  assign step_count_next = (init_q.step_count & ~write_mask[STEP_COUNT_W-1:0]) |
      (apb_pwdata_i[STEP_COUNT_W-1:0] & write_mask[STEP_COUNT_W-1:0]);
  assign table_len_next = (ret_q.table_len & ~write_mask[WRT_IDX_W:0]) |
      (apb_pwdata_i[WRT_IDX_W:0] & write_mask[WRT_IDX_W:0]);

  always_comb begin
    write_illegal = 1'b0;
    if (timing_reg && (pending_q != '0)) write_illegal = 1'b1;
    if (reg_addr == RegParCtrl) begin
      write_illegal = (par_lat_next == '0) || (par_lat_next > PAR_LAT_W'(PAR_LAT_MAX));
    end
    if (reg_addr == RegInitCtrl) begin
      write_illegal = (step_count_next > STEP_COUNT_W'(INIT_STEPS));
    end
    if (reg_addr == RegRetTableLen) begin
      write_illegal = (table_len_next > (WRT_IDX_W + 1)'(WRT_DEPTH));
    end
  end

  // the wheel owns the table while the table method is asked for or in effect
  logic window_locked;

  assign window_locked = (ret_q.mode == RET_TABLE) || (ret_status_i.mode == RET_TABLE);
  assign read_error = !aligned || !mapped || (window_reg && window_locked);
  assign access_error = read_error || (apb_pwrite_i && write_illegal);

  // apb phases
  logic setup;
  logic write_en;
  logic access_en;
  logic table_read;
  logic table_write;

  assign setup = apb_psel_i && !apb_penable_i;
  assign write_en = apb_psel_i && apb_penable_i && apb_pwrite_i && setup_q && !error_q;
  assign access_en = apb_psel_i && apb_penable_i && setup_q && !error_q;

  // A table read is started from the setup phase so that its data can be registered in the
  // first access cycle, which is the one wait state.
  assign table_read = setup && !apb_pwrite_i && aligned && (reg_addr == RegWrData0) &&
      !window_locked;
  assign table_write = setup && apb_pwrite_i && aligned && (reg_addr == RegWrData1) &&
      !window_locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      read_wait_q <= 1'b0;
      setup_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      table_write_q <= 1'b0;
      wdata_q <= '0;
      write_addr_q <= '0;
    end else begin
      ready_q <= !table_read;
      read_wait_q <= table_read;
      setup_q <= setup;
      error_q <= setup && access_error;
      if (read_wait_q) rdata_q <= wrt_rdata_i[DATA_W-1:0];
      else rdata_q <= (setup && !read_error && !apb_pwrite_i && !table_read) ? read_word : '0;
      table_write_q <= table_write;
      // The merged write word and the address are held from the setup phase, so the access
      // phase decodes from flops and the address input only reaches the read and check paths.
      if (setup && apb_pwrite_i) wdata_q <= write_word;
      if (setup) write_addr_q <= reg_addr;
    end
  end

  // table port, a read from the setup phase, a write in the access phase
  assign wrt_en_o = table_read || table_write_q;
  assign wrt_we_o = table_write_q;
  assign wrt_idx_o = index_q;
  assign wrt_wdata_o = wrt_entry_t'({wdata_q[ENTRY_HIGH_W-1:0], data0_q});

  assign apb_pready_o = ready_q;
  assign apb_prdata_o = rdata_q;
  assign apb_pslverr_o = error_q;

  // read-only status views
  bhm_regs_status #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_status (
      .addr_i      (reg_addr),
      .hit_o       (status_hit),
      .rdata_o     (status_rdata),
      .init_done_i (init_done_i),
      .temp_shift_i(temp_shift_i),
      .ref_status_i(ref_status_i),
      .pc_stats_i  (pc_stats_i),
      .ret_status_i(ret_status_i),
      .dlq_status_i(dlq_status_i),
      .pwr_state_i (pwr_state_i)
  );

  // address map
  bhm_regs_map #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (reg_addr),
      .write_addr_i(write_addr_q),
      .write_i     (write_en),
      .wdata_i     (wdata_q),
      .hit_o       (map_hit),
      .rdata_o     (map_rdata),
      .cfg_map_o   (cfg_map_o)
  );

  // error log and scrub registers
  bhm_regs_ecc u_ecc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .addr_i       (reg_addr),
      .write_addr_i (write_addr_q),
      .write_i      (write_en),
      .wdata_i      (wdata_q),
      .clear_bit_i  (apb_pwdata_i[0] && apb_pstrb_i[0]),
      .hit_o        (ecc_hit),
      .rdata_o      (ecc_rdata),
      .cfg_errlog_o (cfg_errlog_o),
      .err_clear_o  (err_clear_o),
      .err_status_i (err_status_i),
      .cfg_scrub_o  (cfg_scrub_o),
      .scrub_count_i(scrub_count_i),
      .scrub_fixed_i(scrub_fixed_i),
      .cbc_flush_o  (cbc_flush_o),
      .cbc_clear_o  (cbc_clear_o),
      .cbc_busy_i   (cbc_busy_i),
      .cbc_stats_i  (cbc_stats_i)
  );

  // register writes
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_events;

  always_comb begin
    logic [StepIdxW-1:0] step;

    timing_d = timing_q;
    refresh_d = refresh_q;
    sched_d = sched_q;
    init_d = init_q;
    par_lat_d = par_lat_q;
    irq_enable_d = irq_enable_q;
    irq_clear = '0;
    irq_set = '0;
    commit_d = 1'b0;
    ret_d = ret_q;
    clear_d = 1'b0;
    power_d = power_q;
    index_d = index_q;
    auto_inc_d = auto_inc_q;
    data0_d = data0_q;
    data1_d = data1_q;
    step = write_addr_q[WordShift+:StepIdxW];

    if (write_en) begin
      unique case (write_addr_q)
        RegIrqStatus: irq_clear = apb_pwdata_i[IRQ_W-1:0] & write_mask[IRQ_W-1:0];
        RegIrqEnable: irq_enable_d = wdata_q[IRQ_W-1:0];
        RegIrqSet: irq_set = apb_pwdata_i[IRQ_W-1:0] & write_mask[IRQ_W-1:0];

        RegTim0: {timing_d.trc, timing_d.tras, timing_d.trp, timing_d.trcd} = wdata_q;
        RegTim1: {timing_d.twtr, timing_d.tfaw, timing_d.trrd_s, timing_d.trrd_l} = wdata_q;
        RegTim2: {timing_d.tccd_s, timing_d.tccd_l, timing_d.trtp, timing_d.twr} = wdata_q;
        RegTim3: {timing_d.tmrd, timing_d.wl, timing_d.rl, timing_d.trtw} = wdata_q;
        RegTim4: begin
          timing_d.trfc   = wdata_q[9:0];
          timing_d.trfcpb = wdata_q[25:16];
        end
        RegTim5: timing_d.trefi = wdata_q[15:0];
        RegTim6: {timing_d.tcksre, timing_d.tpd, timing_d.txp} = wdata_q[23:0];
        RegTim7: timing_d.txs = wdata_q[9:0];
        RegTimCommit: commit_d = apb_pwdata_i[0] && apb_pstrb_i[0];

        RegRefCtrl: begin
          refresh_d.per_bank = wdata_q[0];
          refresh_d.postpone_max = wdata_q[11:8];
          refresh_d.pullin_max = wdata_q[19:16];
        end
        RegRefLimit: {refresh_d.busy_limit, refresh_d.temp_stable} = wdata_q;

        RegSchedWm: begin
          sched_d.wr_high = wdata_q[6:0];
          sched_d.wr_low = wdata_q[14:8];
          sched_d.min_batch = wdata_q[21:16];
        end
        RegSchedAge: sched_d.age_cap = wdata_q[11:0];
        RegSchedPage: begin
          sched_d.idle_min = wdata_q[9:0];
          sched_d.idle_max = wdata_q[25:16];
          sched_d.auto_pre = wdata_q[31];
        end

        RegParCtrl:  par_lat_d = wdata_q[PAR_LAT_W-1:0];
        RegInitCtrl: init_d.step_count = wdata_q[STEP_COUNT_W-1:0];

        RegRetCtrl: ret_d.mode = ret_mode_e'(wdata_q[1:0]);
        RegRetWindow: ret_d.window = wdata_q[RET_TIME_W-1:0];
        RegRetUrgent: ret_d.urgent = wdata_q[RET_TIME_W-1:0];
        RegRetExit: ret_d.exit_sweeps = wdata_q[7:0];
        RegRetWheel: ret_d.slot_period = wdata_q[RET_TIME_W-1:0];
        RegRetStatus: clear_d = apb_pwdata_i[31] && apb_pstrb_i[3];
        RegRetSweep: ret_d.sweep_intervals = wdata_q[15:0];
        RegWrAddr: begin
          index_d = wdata_q[WRT_IDX_W-1:0];
          auto_inc_d = wdata_q[31];
        end
        RegWrData0: data0_d = wdata_q;
        RegWrData1: data1_d = wdata_q[ENTRY_HIGH_W-1:0];
        RegRetTableLen: ret_d.table_len = wdata_q[WRT_IDX_W:0];

        RegPwrCtrl: {power_d.sr_enable, power_d.pd_enable} = wdata_q[1:0];
        RegPwrPdIdle: power_d.pd_idle = wdata_q[15:0];
        RegPwrSrIdle: power_d.sr_idle = wdata_q;
        RegUpdWindow: power_d.upd_window = wdata_q[15:0];
        RegUpdInterval: power_d.upd_interval = wdata_q;

        default: begin
          if (in_block(write_addr_q, RegInitStepBase, StepBlockBytes)) begin
            init_d.steps[step].wait_cycles = wdata_q[15:0];
            init_d.steps[step].value = wdata_q[23:16];
            init_d.steps[step].mr = wdata_q[27:24];
            init_d.steps[step].op = init_op_e'(wdata_q[29:28]);
          end
        end
      endcase
    end

    // window side effects, a table read loads both halves of the entry
    if (access_en && (write_addr_q == RegWrData1) && auto_inc_q) index_d = index_q + 1'b1;
    if (read_wait_q) {data1_d, data0_d} = wrt_rdata_i;
  end

  // interrupts, a new event wins over a clear in the same cycle
  assign irq_events[IrqParErr+:NUM_PC] = par_err_event_i;
  assign irq_events[IrqBusyTimeout+:NUM_PC] = busy_timeout_event_i;
  assign irq_events[IrqRetFallback] = ret_fallback_event_i;
  assign irq_events[IrqEccCe] = ecc_ce_event_i;
  assign irq_events[IrqEccUe] = ecc_ue_event_i;
  assign irq_events[IrqEccBucket] = ecc_bucket_event_i;
  assign irq_events[IrqUpdOverrun] = upd_overrun_event_i;

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_events | irq_set;

  // commit pending, a new commit wins over a done in the same cycle
  assign pending_d = commit_d ? '1 : (pending_q & ~tim_commit_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q <= TIMING_DEFAULT;
      refresh_q <= REFRESH_DEFAULT;
      sched_q <= SCHED_DEFAULT;
      init_q <= init_default();
      par_lat_q <= PAR_LAT_W'(4);
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      commit_q <= 1'b0;
      pending_q <= '0;
      ret_q <= RET_DEFAULT;
      clear_q <= 1'b0;
      power_q <= POWER_DEFAULT;
      overrun_q <= '0;
      index_q <= '0;
      auto_inc_q <= 1'b0;
      data0_q <= '0;
      data1_q <= '0;
    end else begin
      timing_q <= timing_d;
      refresh_q <= refresh_d;
      sched_q <= sched_d;
      init_q <= init_d;
      par_lat_q <= par_lat_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_q & irq_enable_q);
      commit_q <= commit_d;
      pending_q <= pending_d;
      ret_q <= ret_d;
      clear_q <= clear_d;
      power_q <= power_d;
      if (upd_overrun_event_i && (overrun_q != '1)) overrun_q <= overrun_q + 1'b1;
      index_q <= index_d;
      auto_inc_q <= auto_inc_d;
      data0_q <= data0_d;
      data1_q <= data1_d;
    end
  end

  assign cfg_timing_o = timing_q;
  assign tim_commit_o = commit_q;
  assign cfg_refresh_o = refresh_q;
  assign cfg_sched_o = sched_q;
  assign cfg_init_o = init_q;
  assign par_lat_o = par_lat_q;
  assign irq_o = irq_q;
  assign cfg_ret_o = ret_q;
  assign ret_clear_o = clear_q;
  assign cfg_power_o = power_q;

  // blocks are decoded by slicing the address
  `BHM_ASSERT_INIT(StepsAligned, RegInitStepBase % StepBlockBytes == 0)

  // apb protocol
  `BHM_ASSERT_KNOWN(PselKnown, apb_psel_i)
  `BHM_ASSERT_KNOWN(AccessKnown, apb_psel_i ? {apb_penable_i, apb_pwrite_i, apb_paddr_i} : '0)
  `BHM_ASSERT(AccessFollowsSetup, apb_psel_i && apb_penable_i |-> $past
                                  (setup || (apb_psel_i && apb_penable_i && !apb_pready_o)))
  `BHM_ASSERT(SetupLeadsToAccess, setup |=> apb_psel_i && apb_penable_i)
  `BHM_ASSERT(AccessStable, apb_psel_i && apb_penable_i |-> $stable(apb_paddr_i) && $stable
                            (apb_pwrite_i) && $stable(apb_pwdata_i))
  `BHM_ASSERT(ResponseOnlyInAccess,
              (apb_pslverr_o || apb_prdata_o != '0) |-> apb_psel_i && apb_penable_i)

  // register invariants
  `BHM_ASSERT(CommitIsPulse, tim_commit_o |=> !tim_commit_o)
  `BHM_ASSERT(CommitSetsPending, tim_commit_o |-> pending_q == '1)
  `BHM_ASSERT(ParLatLegal, par_lat_q >= PAR_LAT_W'(1) && par_lat_q <= PAR_LAT_W'(PAR_LAT_MAX))
  `BHM_ASSERT(StepCountLegal, init_q.step_count <= STEP_COUNT_W'(INIT_STEPS))
  `BHM_ASSERT(TimingHeldWhilePending, pending_q != '0 |=> $stable(timing_q))
  `BHM_ASSERT(IrqFollowsStatus, irq_o == $past(|(irq_status_q & irq_enable_q)))
  `BHM_ASSERT(ClearIsPulse, ret_clear_o |=> !ret_clear_o)
  `BHM_ASSERT(TableLenLegal, ret_q.table_len <= (WRT_IDX_W + 1)'(WRT_DEPTH))
  `BHM_ASSERT(OverrunSaturates, overrun_q == '1 |=> overrun_q == '1)

  // table window
  `BHM_ASSERT(OneWaitState, !apb_pready_o && read_wait_q |=> apb_pready_o)
  `BHM_ASSERT(WaitOnlyInAccess, read_wait_q |-> apb_psel_i && apb_penable_i && !apb_pwrite_i)
  `BHM_ASSERT(TableReadNotWrite, !(table_read && table_write_q))
  `BHM_ASSERT(TableIdleWhileLocked, wrt_en_o |-> ret_q.mode != RET_TABLE)
  `BHM_ASSERT(TableWriteInAccess, wrt_we_o |-> apb_psel_i && apb_penable_i && apb_pwrite_i)

  `BHM_COVER(SlaveError, apb_pslverr_o)
  `BHM_COVER(CommitWhilePending, write_en && reg_addr == RegTimCommit && pending_q != '0)
  `BHM_COVER(EventAndClear, (irq_events & irq_clear) != '0)
  `BHM_COVER(IrqRaised, irq_o)
  `BHM_COVER(TableRead, wrt_en_o && !wrt_we_o)
  `BHM_COVER(TableWrite, wrt_we_o)
  `BHM_COVER(WindowLocked, apb_pslverr_o && window_locked)

endmodule
