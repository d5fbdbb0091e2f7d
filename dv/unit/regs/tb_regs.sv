module tb_regs;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;
  parameter int unsigned QUEUE_DEPTH = 64;
  parameter int unsigned RANDOM_WRITES = 3000;

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam bit DEFAULT_INSTANCE = (NUM_BANKS == 16) && (ROW_BITS == 14) && (QUEUE_DEPTH == 64);

  typedef enum int {
    KIND_RW,
    KIND_RO,
    KIND_LIVE,
    KIND_W1C,
    KIND_W1S,
    KIND_COMMIT,
    KIND_WINDOW,
    KIND_COUNT,
    KIND_PULSE
  } kind_e;

  typedef struct {
    string name;
    logic [11:0] addr;
    kind_e kind;
    logic [31:0] reset;
    logic [31:0] writable;
    bit instance_reset;
  } reg_entry_t;

  // offsets, kinds, reset values and writable bits
  reg_entry_t regs[$];
  int by_name[string];
  int by_addr[int];
  logic [31:0] model[int];

  logic clk;
  logic rst_n;

  logic [APB_ADDR_W-1:0] paddr;
  logic [2:0] pprot;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  cfg_timing_t cfg_timing;
  logic tim_commit;
  logic [NUM_PC-1:0] tim_commit_done;
  cfg_map_t cfg_map;
  cfg_refresh_t cfg_refresh;
  cfg_sched_t cfg_sched;
  cfg_init_t cfg_init;
  logic [3:0] par_lat;
  logic init_done;
  logic [1:0] temp_shift;
  ref_status_t [NUM_PC-1:0] ref_status;
  pc_stats_t [NUM_PC-1:0] pc_stats;
  logic [NUM_PC-1:0] par_err_event;
  logic [NUM_PC-1:0] busy_timeout_event;
  cfg_ret_t cfg_ret;
  logic ret_clear;
  ret_status_t ret_status;
  dlq_status_t [NUM_PC-1:0] dlq_status;
  logic ret_fallback_event;
  logic wrt_en;
  logic wrt_we;
  logic [WRT_IDX_W-1:0] wrt_idx;
  wrt_entry_t wrt_wdata;
  wrt_entry_t wrt_rdata;
  cfg_power_t cfg_power;
  pwr_state_e pwr_state;
  logic upd_overrun_event;
  cfg_errlog_t cfg_errlog;
  logic err_clear;
  err_status_t err_status;
  logic ecc_ce_event;
  logic ecc_ue_event;
  logic ecc_bucket_event;
  cfg_scrub_t cfg_scrub;
  logic [31:0] scrub_count;
  logic [31:0] scrub_fixed;
  logic cbc_flush;
  logic cbc_clear;
  logic [NUM_PC-1:0] cbc_busy;
  cbc_stats_t [NUM_PC-1:0] cbc_stats;
  logic irq;

  int errors = 0;
  int checks = 0;

  bhm_regs #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .apb_paddr_i         (paddr),
      .apb_pprot_i         (pprot),
      .apb_psel_i          (psel),
      .apb_penable_i       (penable),
      .apb_pwrite_i        (pwrite),
      .apb_pwdata_i        (pwdata),
      .apb_pstrb_i         (pstrb),
      .apb_pready_o        (pready),
      .apb_prdata_o        (prdata),
      .apb_pslverr_o       (pslverr),
      .cfg_timing_o        (cfg_timing),
      .tim_commit_o        (tim_commit),
      .tim_commit_done_i   (tim_commit_done),
      .cfg_map_o           (cfg_map),
      .cfg_refresh_o       (cfg_refresh),
      .cfg_sched_o         (cfg_sched),
      .cfg_init_o          (cfg_init),
      .par_lat_o           (par_lat),
      .init_done_i         (init_done),
      .temp_shift_i        (temp_shift),
      .ref_status_i        (ref_status),
      .pc_stats_i          (pc_stats),
      .par_err_event_i     (par_err_event),
      .busy_timeout_event_i(busy_timeout_event),
      .cfg_ret_o           (cfg_ret),
      .ret_clear_o         (ret_clear),
      .ret_status_i        (ret_status),
      .dlq_status_i        (dlq_status),
      .ret_fallback_event_i(ret_fallback_event),
      .wrt_en_o            (wrt_en),
      .wrt_we_o            (wrt_we),
      .wrt_idx_o           (wrt_idx),
      .wrt_wdata_o         (wrt_wdata),
      .wrt_rdata_i         (wrt_rdata),
      .cfg_power_o         (cfg_power),
      .pwr_state_i         (pwr_state),
      .upd_overrun_event_i (upd_overrun_event),
      .cfg_errlog_o        (cfg_errlog),
      .err_clear_o         (err_clear),
      .err_status_i        (err_status),
      .ecc_ce_event_i      (ecc_ce_event),
      .ecc_ue_event_i      (ecc_ue_event),
      .ecc_bucket_event_i  (ecc_bucket_event),
      .cfg_scrub_o         (cfg_scrub),
      .scrub_count_i       (scrub_count),
      .scrub_fixed_i       (scrub_fixed),
      .cbc_flush_o         (cbc_flush),
      .cbc_clear_o         (cbc_clear),
      .cbc_busy_i          (cbc_busy),
      .cbc_stats_i         (cbc_stats),
      .irq_o               (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // register table
  function automatic void add(string name, int addr, kind_e kind, logic [31:0] reset,
                              logic [31:0] writable, bit instance_reset = 1'b0);
    reg_entry_t entry;
    entry.name = name;
    entry.addr = 12'(addr);
    entry.kind = kind;
    entry.reset = reset;
    entry.writable = writable;
    entry.instance_reset = instance_reset;
    by_name[name] = regs.size();
    by_addr[addr] = regs.size();
    regs.push_back(entry);
  endfunction

  function automatic logic [5:0] default_sel(string field, int bit_index);
    if (field == "bank") return 6'(3 + bit_index);
    if (field == "row") return 6'(3 + BANK_W + bit_index);
    if (bit_index < 2) return 6'(1 + bit_index);
    return 6'(3 + BANK_W + ROW_BITS + bit_index - 2);
  endfunction

  function automatic void build_table();
    logic [31:0] reset;
    logic [31:0] writable;

    add("ID", 'h000, KIND_RO, 32'h4842_4D43, '0);
    add("VERSION", 'h004, KIND_RO, 32'h0000_0300, '0);
    add("PARAMS", 'h008, KIND_RO, {
        4'd0, 4'(NUM_PC), 1'b0, 7'(QUEUE_DEPTH), 3'd0, 5'(ROW_BITS), 2'd0, 6'(NUM_BANKS)}, '0,
        1'b1);
    add("STATUS", 'h00C, KIND_LIVE, '0, '0);
    add("IRQ_STATUS", 'h010, KIND_W1C, '0, 32'h0000_01FF);
    add("IRQ_ENABLE", 'h014, KIND_RW, '0, 32'h0000_01FF);
    add("IRQ_SET", 'h018, KIND_W1S, '0, 32'h0000_01FF);

    add("TIM0", 'h040, KIND_RW, 32'h1811_080C, '1);
    add("TIM1", 'h044, KIND_RW, 32'h0414_0404, '1);
    add("TIM2", 'h048, KIND_RW, 32'h0101_0308, '1);
    add("TIM3", 'h04C, KIND_RW, 32'h0403_0807, '1);
    add("TIM4", 'h050, KIND_RW, 32'h0024_0048, 32'h03FF_03FF);
    add("TIM5", 'h054, KIND_RW, 32'h0000_061A, 32'h0000_FFFF);
    add("TIM6", 'h058, KIND_RW, 32'h0002_0203, 32'h00FF_FFFF);
    add("TIM7", 'h05C, KIND_RW, 32'h0000_004C, 32'h0000_03FF);
    add("TIM_COMMIT", 'h070, KIND_COMMIT, '0, '0);

    add("MAP_PC", 'h080, KIND_RW, '0, 32'h3F);
    for (int word = 0; word < 2; word++) begin
      reset = '0;
      writable = '0;
      for (int i = 0; i < 4; i++) begin
        if (4 * word + i < BANK_W) begin
          reset[8*i+:6] = default_sel("bank", 4 * word + i);
          writable[8*i+:6] = '1;
        end
      end
      add($sformatf("MAP_BANK%0d", word), 'h084 + 4 * word, KIND_RW, reset, writable, 1'b1);
    end
    for (int word = 0; word < 4; word++) begin
      reset = '0;
      writable = '0;
      for (int i = 0; i < 4; i++) begin
        if (4 * word + i < ROW_BITS) begin
          reset[8*i+:6] = default_sel("row", 4 * word + i);
          writable[8*i+:6] = '1;
        end
      end
      add($sformatf("MAP_ROW%0d", word), 'h090 + 4 * word, KIND_RW, reset, writable, 1'b1);
    end
    for (int word = 0; word < 2; word++) begin
      reset = '0;
      writable = '0;
      for (int i = 0; i < 4; i++) begin
        if (4 * word + i < 5) begin
          reset[8*i+:6] = default_sel("slot", 4 * word + i);
          writable[8*i+:6] = '1;
        end
      end
      add($sformatf("MAP_SLOT%0d", word), 'h0A0 + 4 * word, KIND_RW, reset, writable, 1'b1);
    end
    for (int word = 0; word < 3; word++) begin
      writable = '0;
      for (int half = 0; half < 2; half++) begin
        if (2 * word + half < BANK_W) writable[16*half+:16] = 16'((32'd1 << ROW_BITS) - 1);
      end
      add($sformatf("MAP_XOR%0d", word), 'h0A8 + 4 * word, KIND_RW, '0, writable, 1'b1);
    end

    add("REF_CTRL", 'h0C0, KIND_RW, 32'h0008_0801, 32'h000F_0F01);
    add("REF_LIMIT", 'h0C4, KIND_RW, 32'h0190_0190, '1);
    for (int pc = 0; pc < 2; pc++) begin
      for (int k = 0; k < 4; k++) begin
        add($sformatf("REF_STAT%0d_PC%0d", k, pc), 'h0E0 + 16 * pc + 4 * k, KIND_LIVE, '0, '0);
      end
    end

    add("SCHED_WM", 'h100, KIND_RW, 32'h0008_0818, 32'h003F_7F7F);
    add("SCHED_AGE", 'h104, KIND_RW, 32'h0000_0200, 32'h0000_0FFF);
    add("SCHED_PAGE", 'h108, KIND_RW, 32'h8100_0008, 32'h83FF_03FF);

    add("PAR_CTRL", 'h140, KIND_RW, 32'h0000_0004, 32'h0000_000F);
    add("PAR_REPLAY_PC0", 'h148, KIND_LIVE, '0, '0);
    add("PAR_REPLAY_PC1", 'h14C, KIND_LIVE, '0, '0);
    for (int pc = 0; pc < 2; pc++) begin
      add($sformatf("STATS_ACT_PC%0d", pc), 'h160 + 16 * pc, KIND_LIVE, '0, '0);
      add($sformatf("STATS_RD_PC%0d", pc), 'h164 + 16 * pc, KIND_LIVE, '0, '0);
      add($sformatf("STATS_WR_PC%0d", pc), 'h168 + 16 * pc, KIND_LIVE, '0, '0);
      add($sformatf("STATS_PAR_ERR_PC%0d", pc), 'h16C + 16 * pc, KIND_LIVE, '0, '0);
    end

    add("INIT_CTRL", 'h180, KIND_RW, 32'h0000_0004, 32'h0000_001F);
    for (int step = 0; step < 16; step++) begin
      case (step)
        0: reset = 32'h1000_0000;
        1, 2: reset = 32'h2000_0000;
        3: reset = 32'h3000_0010;
        default: reset = 32'h3000_0000;
      endcase
      add($sformatf("INIT_STEP%0d", step), 'h1C0 + 4 * step, KIND_RW, reset, 32'h3FFF_FFFF);
    end

    add("RET_CTRL", 'h200, KIND_RW, '0, 32'h0000_0003);
    add("RET_WINDOW", 'h204, KIND_RW, 32'd25000, 32'h00FF_FFFF);
    add("RET_URGENT", 'h208, KIND_RW, 32'd6250, 32'h00FF_FFFF);
    add("RET_EXIT", 'h20C, KIND_RW, 32'd2, 32'h0000_00FF);
    add("RET_WHEEL", 'h210, KIND_RW, 32'd1562, 32'h00FF_FFFF);
    add("RET_STATUS", 'h214, KIND_LIVE, '0, '0);
    add("RET_COUNT0", 'h218, KIND_LIVE, '0, '0);
    add("RET_COUNT1", 'h21C, KIND_LIVE, '0, '0);
    add("RET_COUNT2", 'h220, KIND_LIVE, '0, '0);
    add("RET_SWEEP", 'h224, KIND_RW, 32'd8192, 32'h0000_FFFF);
    add("RET_DLQ0", 'h228, KIND_LIVE, '0, '0);
    add("RET_DLQ1", 'h22C, KIND_LIVE, '0, '0);
    add("WR_ADDR", 'h230, KIND_WINDOW, '0, 32'h8000_1FFF);
    add("WR_DATA0", 'h234, KIND_WINDOW, '0, 32'hFFFF_FFFF);
    add("WR_DATA1", 'h238, KIND_WINDOW, '0, 32'h0000_007F);
    add("RET_TABLE_LEN", 'h23C, KIND_RW, '0, 32'h0000_3FFF);

    add("ERR_COUNT", 'h240, KIND_LIVE, '0, '0);
    add("ERR_BUCKET", 'h244, KIND_RW, 32'h0000_0008, 32'h0000_00FF);
    add("ERR_LEAK", 'h248, KIND_RW, 32'd400000000, 32'hFFFF_FFFF);
    add("ERR_CLEAR", 'h24C, KIND_PULSE, '0, '0);
    add("ERR_CE_FIRST_ADDR", 'h250, KIND_LIVE, '0, '0);
    add("ERR_CE_FIRST_SYND", 'h254, KIND_LIVE, '0, '0);
    add("ERR_CE_LAST_ADDR", 'h258, KIND_LIVE, '0, '0);
    add("ERR_CE_LAST_SYND", 'h25C, KIND_LIVE, '0, '0);
    add("ERR_UE_FIRST_ADDR", 'h260, KIND_LIVE, '0, '0);
    add("ERR_UE_FIRST_SYND", 'h264, KIND_LIVE, '0, '0);
    add("ERR_UE_LAST_ADDR", 'h268, KIND_LIVE, '0, '0);
    add("ERR_UE_LAST_SYND", 'h26C, KIND_LIVE, '0, '0);
    add("ERR_BUCKET_ROW", 'h270, KIND_LIVE, '0, '0);
    add("SCRUB_CTRL", 'h280, KIND_RW, '0, 32'h0000_0001);
    add("SCRUB_INTERVAL", 'h284, KIND_RW, 32'd1024, 32'hFFFF_FFFF);
    add("SCRUB_COUNT", 'h288, KIND_LIVE, '0, '0);
    add("SCRUB_FIXED", 'h28C, KIND_LIVE, '0, '0);
    add("CBC_CTRL", 'h290, KIND_LIVE, '0, '0);
    for (int pc = 0; pc < 2; pc++) begin
      add($sformatf("CBC_HIT_PC%0d", pc), 'h2A0 + 16 * pc, KIND_LIVE, '0, '0);
      add($sformatf("CBC_MISS_PC%0d", pc), 'h2A4 + 16 * pc, KIND_LIVE, '0, '0);
      add($sformatf("CBC_FILL_PC%0d", pc), 'h2A8 + 16 * pc, KIND_LIVE, '0, '0);
      add($sformatf("CBC_WB_PC%0d", pc), 'h2AC + 16 * pc, KIND_LIVE, '0, '0);
    end
    add("PWR_CTRL", 'h2C0, KIND_RW, '0, 32'h0000_0003);
    add("PWR_PD_IDLE", 'h2C4, KIND_RW, 32'd64, 32'h0000_FFFF);
    add("PWR_SR_IDLE", 'h2C8, KIND_RW, 32'd400000, 32'hFFFF_FFFF);
    add("PWR_STATE", 'h2CC, KIND_LIVE, '0, '0);
    add("UPD_WINDOW", 'h300, KIND_RW, 32'd400, 32'h0000_FFFF);
    add("UPD_INTERVAL", 'h304, KIND_RW, '0, 32'hFFFF_FFFF);
    add("UPD_OVERRUN", 'h308, KIND_COUNT, '0, '0);
  endfunction

  // reference models of the irq, commit, clear and overrun logic, cycle by cycle
  logic [8:0] exp_status;
  logic [8:0] exp_enable;
  logic exp_irq;
  logic exp_commit;
  logic [NUM_PC-1:0] exp_pending;
  logic exp_clear;
  logic exp_err_clear;
  logic exp_cbc_flush;
  logic exp_cbc_clear;
  logic [15:0] exp_overrun;
  bit bus_error_expected;

  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_status <= '0;
      exp_enable <= '0;
      exp_irq <= 1'b0;
      exp_commit <= 1'b0;
      exp_pending <= '0;
      exp_clear <= 1'b0;
      exp_err_clear <= 1'b0;
      exp_cbc_flush <= 1'b0;
      exp_cbc_clear <= 1'b0;
      exp_overrun <= '0;
    end else begin
      logic [8:0] set;
      logic [8:0] clear;
      logic [8:0] lanes;
      logic access;

      access = psel && penable && pwrite && !bus_error_expected;
      lanes = lane_mask(pstrb) [8:0];
      set = {
        upd_overrun_event,
        ecc_bucket_event,
        ecc_ue_event,
        ecc_ce_event,
        ret_fallback_event,
        busy_timeout_event,
        par_err_event
      };
      clear = '0;
      if (access && paddr == 12'h018) set |= pwdata[8:0] & lanes;
      if (access && paddr == 12'h010) clear = pwdata[8:0] & lanes;
      if (access && paddr == 12'h014) begin
        exp_enable <= (exp_enable & ~lanes) | (pwdata[8:0] & lanes);
      end
      exp_status <= (exp_status & ~clear) | set;
      exp_irq <= |(exp_status & exp_enable);

      exp_commit <= access && paddr == 12'h070 && pwdata[0] && pstrb[0];
      if (access && paddr == 12'h070 && pwdata[0] && pstrb[0]) exp_pending <= '1;
      else exp_pending <= exp_pending & ~tim_commit_done;

      exp_clear <= access && paddr == 12'h214 && pwdata[31] && pstrb[3];
      exp_err_clear <= access && paddr == 12'h24C && pwdata[0] && pstrb[0];
      exp_cbc_flush <= access && paddr == 12'h290 && pwdata[0] && pstrb[0];
      exp_cbc_clear <= access && paddr == 12'h290 && pwdata[1] && pstrb[0];
      if (upd_overrun_event && exp_overrun != 16'hFFFF) exp_overrun <= exp_overrun + 1'b1;
    end
  end

  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      check(irq === exp_irq, $sformatf("irq_o %b, expected %b", irq, exp_irq));
      check(tim_commit === exp_commit, $sformatf(
            "tim_commit_o %b, expected %b", tim_commit, exp_commit));
      check(ret_clear === exp_clear, $sformatf("ret_clear_o %b, expected %b", ret_clear, exp_clear
            ));
      check(err_clear === exp_err_clear, $sformatf(
            "err_clear_o %b, expected %b", err_clear, exp_err_clear));
      check(cbc_flush === exp_cbc_flush, $sformatf(
            "cbc_flush_o %b, expected %b", cbc_flush, exp_cbc_flush));
      check(cbc_clear === exp_cbc_clear, $sformatf(
            "cbc_clear_o %b, expected %b", cbc_clear, exp_cbc_clear));
      check(!$isunknown({wrt_en, wrt_we}), "table port enable unknown");
    end else begin
      check(pready === 1'b0, "pready_o high in reset");
      check(
          wrt_en === 1'b0 && ret_clear === 1'b0 && err_clear === 1'b0 && cbc_flush === 1'b0 &&
                cbc_clear === 1'b0,
          "table port or clear active in reset");
    end
  end

  // weak-row table RAM: one cycle read latency, other cycles return noise
  wrt_entry_t table_ram[WRT_DEPTH];
  wrt_entry_t exp_table[WRT_DEPTH];
  int table_reads;
  int table_writes;
  logic [WRT_IDX_W-1:0] last_table_idx;
  wrt_entry_t last_table_wdata;
  bit in_transfer;

  always @(posedge clk) begin
    wrt_rdata <= $bits(wrt_entry_t)'({$urandom(), $urandom()});
    if (rst_n && wrt_en === 1'b1) begin
      check(in_transfer, "table access outside a transfer");
      last_table_idx = wrt_idx;
      if (wrt_we) begin
        table_writes++;
        last_table_wdata   = wrt_wdata;
        table_ram[wrt_idx] = wrt_wdata;
      end else begin
        table_reads++;
        wrt_rdata <= table_ram[wrt_idx];
      end
    end
  end

  // APB4 bus-functional model. A read of WR_DATA0 that is not refused takes one wait state
  // and one table read, a write of WR_DATA1 that is not refused one table write.
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                            input bit expect_error = 1'b0);
    bit table_read;
    bit table_write;
    int reads_before;
    int writes_before;
    int waits;

    table_read  = !write && addr == 12'h234 && !expect_error;
    table_write = write && addr == 12'h238 && !expect_error;
    @(negedge clk);
    bus_error_expected = expect_error;
    in_transfer = 1'b1;
    reads_before = table_reads;
    writes_before = table_writes;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : $urandom();
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waits < 4) begin
      check(pslverr === 1'b0 && prdata === '0, $sformatf(
            "response while pready_o is low at 0x%03h", addr));
      waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    check(waits == int'(table_read), $sformatf(
          "%s 0x%03h: %0d wait states, expected %0d",
          write ? "write" : "read",
          addr,
          waits,
          int'(table_read)
          ));
    check(err === expect_error, $sformatf(
          "%s 0x%03h: pslverr %b, expected %b", write ? "write" : "read", addr, err, expect_error));
    if (err) check(rdata === '0, $sformatf("read data 0x%08h with pslverr at 0x%03h", rdata, addr));
    #1;
    in_transfer = 1'b0;
    check(
        table_reads - reads_before == int'(table_read), $sformatf(
        "0x%03h: %0d table reads, expected %0d", addr, table_reads - reads_before, int'(table_read)
        ));
    check(table_writes - writes_before == int'(table_write), $sformatf(
          "0x%03h: %0d table writes, expected %0d",
          addr,
          table_writes - writes_before,
          int'(table_write)
          ));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, data, strb, rdata, err, expect_error);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic err;
    apb_access(1'b0, addr, '0, '0, data, err, expect_error);
  endtask

  // the wheel owns the table while the table method is asked for or in effect
  function automatic bit window_locked();
    return word("RET_CTRL") == 32'd3 || ret_status.mode == RET_TABLE;
  endfunction

  function automatic logic [WRT_IDX_W-1:0] window_index();
    logic [31:0] addr_word;
    addr_word = word("WR_ADDR");
    return addr_word[WRT_IDX_W-1:0];
  endfunction

  // one access through the model: expected response, read data and side effects
  task automatic access (input bit write, input int index, input logic [31:0] data = '0,
                         input logic [3:0] strb = 4'hF, input string when = "");
    logic [31:0] next;
    logic [31:0] expected;
    logic [31:0] rdata;
    logic err;
    logic [WRT_IDX_W-1:0] table_index;
    logic [31:0] addr_word;
    logic [31:0] high_word;
    bit bad;
    bit writable;

    writable = regs[index].kind inside {KIND_RW, KIND_WINDOW};
    next = merged(index, data, strb);
    bad = regs[index].kind == KIND_WINDOW && window_locked();
    if (write && writable && refused(index, next)) bad = 1'b1;
    expected = bad ? '0 : expected_value(index);
    table_index = window_index();

    apb_access(write, regs[index].addr, data, strb, rdata, err, bad);
    if (!write) begin
      check(rdata === expected, $sformatf(
            "%s%s read 0x%08h, expected 0x%08h", when, regs[index].name, rdata, expected));
    end
    if (bad) return;
    if (write && writable) model[index] = next;

    // table window side effects
    if (regs[index].name == "WR_DATA0" && !write) begin
      check(last_table_idx === table_index, $sformatf(
            "table read of entry %0d, expected %0d", last_table_idx, table_index));
      model[by_name["WR_DATA0"]] = exp_table[table_index][31:0];
      model[by_name["WR_DATA1"]] = 32'(exp_table[table_index][38:32]);
    end
    if (regs[index].name == "WR_DATA1") begin
      if (write) begin
        high_word = word("WR_DATA1");
        exp_table[table_index] = {high_word[6:0], word("WR_DATA0")};
        check(last_table_idx === table_index && last_table_wdata === exp_table[table_index],
              $sformatf(
              "table write of 0x%h to entry %0d, expected 0x%h to %0d",
              last_table_wdata,
              last_table_idx,
              exp_table[table_index],
              table_index
              ));
      end
      addr_word = word("WR_ADDR");
      if (addr_word[31]) begin
        addr_word[WRT_IDX_W-1:0]  = table_index + 1'b1;
        model[by_name["WR_ADDR"]] = addr_word;
      end
    end
  endtask

  // write through the model: refused writes expect pslverr and leave the model alone
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    if (!by_addr.exists(int'(addr))) apb_write(addr, data, strb, 1'b1);
    else access (1'b1, by_addr[int'(addr)], data, strb);
  endtask

  task automatic read_reg(input logic [11:0] addr, input string when = "");
    access (1'b0, by_addr[int'(addr)], '0, 4'h0, when);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === expected, $sformatf(
          "%s at 0x%03h: read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // record registers: WORD 2:0, SLOT 7:3, ROW 23:8, BANK 28:24, PC 29, VALID 31
  function automatic logic [31:0] record_value(string name, err_status_t err_status);
    err_record_t record;
    logic [31:0] value;
    case (name.substr(
        4, 10
    ))
      "CE_FIRS": record = err_status.ce_first;
      "CE_LAST": record = err_status.ce_last;
      "UE_FIRS": record = err_status.ue_first;
      "UE_LAST": record = err_status.ue_last;
      default: begin
        record = err_status.bucket_row;
        record.slot = '0;
        record.word = '0;
      end
    endcase
    value = '0;
    if (name.substr(name.len() - 4, name.len() - 1) == "SYND") begin
      value[7:0] = record.synd;
    end else begin
      value[2:0] = record.word;
      value[7:3] = record.slot;
      value[23:8] = record.row;
      value[28:24] = record.bank;
      value[29] = record.pc;
      value[31] = record.valid;
    end
    return value;
  endfunction

  // value a register should read, from the model and the tb's own inputs
  function automatic logic [31:0] live_value(string name);
    return decode_live(
        name,
        init_done,
        temp_shift,
        ref_status,
        pc_stats,
        ret_status,
        dlq_status,
        pwr_state,
        err_status,
        scrub_count,
        scrub_fixed,
        exp_cbc_flush,
        cbc_busy,
        cbc_stats
    );
  endfunction

  // The inputs are arguments of the same names, so that Verilator can leave the function out of
  // line. Inlined at every register access, it made a third of the testbench's C++.
  function automatic logic [31:0] decode_live(
      string name, logic init_done, logic [1:0] temp_shift, ref_status_t [NUM_PC-1:0] ref_status,
      pc_stats_t [NUM_PC-1:0] pc_stats, ret_status_t ret_status,
      dlq_status_t [NUM_PC-1:0] dlq_status, pwr_state_e pwr_state, err_status_t err_status,
      logic [31:0] scrub_count, logic [31:0] scrub_fixed, logic exp_cbc_flush,
      logic [NUM_PC-1:0] cbc_busy, cbc_stats_t [NUM_PC-1:0] cbc_stats);
    /*verilator no_inline_task*/
    logic [31:0] value;
    int pc;
    value = '0;
    pc = (name.substr(name.len() - 1, name.len() - 1) == "1") ? 1 : 0;
    if (name == "STATUS") begin
      value[0]   = init_done;
      value[5:4] = temp_shift;
    end else if (name.substr(0, 8) == "REF_STAT0") begin
      value[4:0]   = ref_status[pc].owed;
      value[12:8]  = ref_status[pc].pulled_in;
      value[18:16] = ref_status[pc].rate_shift;
    end else if (name.substr(0, 8) == "REF_STAT1") begin
      value[15:0]  = ref_status[pc].busy_ext_count;
      value[31:16] = ref_status[pc].busy_ext_max;
    end else if (name.substr(0, 8) == "REF_STAT2") begin
      value[15:0] = ref_status[pc].busy_timeout_count;
    end else if (name.substr(0, 8) == "REF_STAT3") begin
      value = ref_status[pc].ref_count;
    end else if (name.substr(0, 8) == "STATS_ACT") begin
      value = pc_stats[pc].act_count;
    end else if (name.substr(0, 7) == "STATS_RD") begin
      value = pc_stats[pc].rd_count;
    end else if (name.substr(0, 7) == "STATS_WR") begin
      value = pc_stats[pc].wr_count;
    end else if (name.substr(0, 12) == "STATS_PAR_ERR") begin
      value[15:0]  = pc_stats[pc].par_err_count;
      value[31:16] = pc_stats[pc].stray_rd_count;
    end else if (name.substr(0, 9) == "PAR_REPLAY") begin
      value[15:0] = pc_stats[pc].replay_count;
    end else if (name == "RET_STATUS") begin
      value[0]   = ret_status.fallback;
      value[1]   = ret_status.changing;
      value[6:4] = ret_status.first_cause;
      value[9:8] = ret_status.mode;
    end else if (name == "RET_COUNT0") begin
      value = {ret_status.seq_gap_count, ret_status.crc_count};
    end else if (name == "RET_COUNT1") begin
      value = {ret_status.missed_count, ret_status.overflow_count};
    end else if (name == "RET_COUNT2") begin
      value = {ret_status.stray_frame_count, ret_status.busy_timeout_count};
    end else if (name.substr(0, 6) == "RET_DLQ") begin
      value[6:0]  = dlq_status[pc].count;
      value[14:8] = dlq_status[pc].peak;
    end else if (name == "PWR_STATE") begin
      value[1:0] = pwr_state;
    end else if (name == "ERR_COUNT") begin
      value = {err_status.ue_count, err_status.ce_count};
    end else if (name.substr(0, 2) == "ERR") begin
      value = record_value(name, err_status);
    end else if (name == "SCRUB_COUNT") begin
      value = scrub_count;
    end else if (name == "SCRUB_FIXED") begin
      value = scrub_fixed;
    end else if (name == "CBC_CTRL") begin
      // a flush pulse still in flight reads as busy
      value[8] = exp_cbc_flush || cbc_busy != '0;
    end else if (name.substr(0, 6) == "CBC_HIT") begin
      value = cbc_stats[pc].hit_count;
    end else if (name.substr(0, 7) == "CBC_MISS") begin
      value = cbc_stats[pc].miss_count;
    end else if (name.substr(0, 7) == "CBC_FILL") begin
      value = cbc_stats[pc].fill_count;
    end else if (name.substr(0, 5) == "CBC_WB") begin
      value = cbc_stats[pc].wb_count;
    end else begin
      $fatal(1, "no live value for %s", name);
    end
    return value;
  endfunction

  function automatic logic [31:0] expected_value(int index);
    case (regs[index].kind)
      KIND_RW: return model[index];
      KIND_RO: return regs[index].reset;
      KIND_LIVE: return live_value(regs[index].name);
      KIND_W1C: return 32'(exp_status);
      KIND_COMMIT: return {22'd0, exp_pending, 8'd0};
      KIND_COUNT: return 32'(exp_overrun);
      KIND_WINDOW: begin
        if (regs[index].name == "WR_DATA0") return exp_table[window_index()][31:0];
        return model[index];
      end
      default: return '0;
    endcase
  endfunction

  function automatic void reset_model();
    model.delete();
    foreach (regs[i]) model[i] = regs[i].reset;
  endfunction

  function automatic logic [31:0] word(string name);
    return model[by_name[name]];
  endfunction

  // configuration outputs rebuilt from the register words
  task automatic check_outputs(string when);
    cfg_timing_t timing;
    cfg_map_t map;
    cfg_refresh_t refresh;
    cfg_sched_t sched;
    cfg_init_t init;
    logic [31:0] tim[8];
    logic [31:0] bank[2];
    logic [31:0] row[4];
    logic [31:0] slot[2];
    logic [31:0] xor_mask[3];
    logic [31:0] ref_ctrl;
    logic [31:0] ref_limit;
    logic [31:0] sched_wm;
    logic [31:0] sched_age;
    logic [31:0] sched_page;
    logic [31:0] step;
    logic [31:0] par_ctrl;
    cfg_ret_t ret;
    cfg_power_t power;
    logic [31:0] power_ctrl;
    cfg_errlog_t errlog;
    cfg_scrub_t scrub;

    @(negedge clk);
    for (int i = 0; i < 8; i++) tim[i] = word($sformatf("TIM%0d", i));
    for (int i = 0; i < 2; i++) bank[i] = word($sformatf("MAP_BANK%0d", i));
    for (int i = 0; i < 4; i++) row[i] = word($sformatf("MAP_ROW%0d", i));
    for (int i = 0; i < 2; i++) slot[i] = word($sformatf("MAP_SLOT%0d", i));
    for (int i = 0; i < 3; i++) xor_mask[i] = word($sformatf("MAP_XOR%0d", i));
    ref_ctrl = word("REF_CTRL");
    ref_limit = word("REF_LIMIT");
    sched_wm = word("SCHED_WM");
    sched_age = word("SCHED_AGE");
    sched_page = word("SCHED_PAGE");
    par_ctrl = word("PAR_CTRL");

    {timing.trc, timing.tras, timing.trp, timing.trcd} = tim[0];
    {timing.twtr, timing.tfaw, timing.trrd_s, timing.trrd_l} = tim[1];
    {timing.tccd_s, timing.tccd_l, timing.trtp, timing.twr} = tim[2];
    {timing.tmrd, timing.wl, timing.rl, timing.trtw} = tim[3];
    timing.trfc = tim[4][9:0];
    timing.trfcpb = tim[4][25:16];
    timing.trefi = tim[5][15:0];
    timing.txp = tim[6][7:0];
    timing.tpd = tim[6][15:8];
    timing.tcksre = tim[6][23:16];
    timing.txs = tim[7][9:0];
    check(cfg_timing === timing, $sformatf(
          "%s: cfg_timing_o 0x%h, expected 0x%h", when, cfg_timing, timing));

    map.pc_sel = 6'(word("MAP_PC"));
    for (int i = 0; i < 5; i++) begin
      map.bank_sel[i] = bank[i/4][8*(i%4)+:6];
      map.slot_sel[i] = slot[i/4][8*(i%4)+:6];
      map.bank_xor[i] = xor_mask[i/2][16*(i%2)+:16];
    end
    for (int j = 0; j < 16; j++) map.row_sel[j] = row[j/4][8*(j%4)+:6];
    check(cfg_map === map, $sformatf("%s: cfg_map_o 0x%h, expected 0x%h", when, cfg_map, map));

    refresh.per_bank = ref_ctrl[0];
    refresh.postpone_max = ref_ctrl[11:8];
    refresh.pullin_max = ref_ctrl[19:16];
    refresh.temp_stable = ref_limit[15:0];
    refresh.busy_limit = ref_limit[31:16];
    check(cfg_refresh === refresh, $sformatf(
          "%s: cfg_refresh_o 0x%h, expected 0x%h", when, cfg_refresh, refresh));

    sched.wr_high = sched_wm[6:0];
    sched.wr_low = sched_wm[14:8];
    sched.min_batch = sched_wm[21:16];
    sched.age_cap = sched_age[11:0];
    sched.idle_min = sched_page[9:0];
    sched.idle_max = sched_page[25:16];
    sched.auto_pre = sched_page[31];
    check(cfg_sched === sched, $sformatf(
          "%s: cfg_sched_o 0x%h, expected 0x%h", when, cfg_sched, sched));

    init.step_count = 5'(word("INIT_CTRL"));
    for (int n = 0; n < 16; n++) begin
      step = word($sformatf("INIT_STEP%0d", n));
      init.steps[n].wait_cycles = step[15:0];
      init.steps[n].value = step[23:16];
      init.steps[n].mr = step[27:24];
      init.steps[n].op = init_op_e'(step[29:28]);
    end
    check(cfg_init === init, $sformatf("%s: cfg_init_o 0x%h, expected 0x%h", when, cfg_init, init));

    check(par_lat === par_ctrl[3:0], $sformatf(
          "%s: par_lat_o %0d, expected %0d", when, par_lat, par_ctrl[3:0]));

    ret.mode = ret_mode_e'(word("RET_CTRL") & 32'h3);
    ret.window = 24'(word("RET_WINDOW"));
    ret.urgent = 24'(word("RET_URGENT"));
    ret.exit_sweeps = 8'(word("RET_EXIT"));
    ret.slot_period = 24'(word("RET_WHEEL"));
    ret.sweep_intervals = 16'(word("RET_SWEEP"));
    ret.table_len = 14'(word("RET_TABLE_LEN"));
    check(cfg_ret === ret, $sformatf("%s: cfg_ret_o 0x%h, expected 0x%h", when, cfg_ret, ret));

    power_ctrl = word("PWR_CTRL");
    power.pd_enable = power_ctrl[0];
    power.sr_enable = power_ctrl[1];
    power.pd_idle = 16'(word("PWR_PD_IDLE"));
    power.sr_idle = word("PWR_SR_IDLE");
    power.upd_window = 16'(word("UPD_WINDOW"));
    power.upd_interval = word("UPD_INTERVAL");
    check(cfg_power === power, $sformatf(
          "%s: cfg_power_o 0x%h, expected 0x%h", when, cfg_power, power));

    errlog.threshold = 8'(word("ERR_BUCKET"));
    errlog.leak = word("ERR_LEAK");
    check(cfg_errlog === errlog, $sformatf(
          "%s: cfg_errlog_o 0x%h, expected 0x%h", when, cfg_errlog, errlog));
    scrub.enable   = word("SCRUB_CTRL") & 32'h1;
    scrub.interval = word("SCRUB_INTERVAL");
    check(cfg_scrub === scrub, $sformatf(
          "%s: cfg_scrub_o 0x%h, expected 0x%h", when, cfg_scrub, scrub));
  endtask

  task automatic read_all(string when);
    foreach (regs[i]) access (1'b0, i, '0, 4'h0, {when, ": "});
    check_outputs(when);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0, "outputs in reset");
    rst_n = 1'b1;
    reset_model();
  endtask

  function automatic void drive_status_random();
    logic [255:0] noise;
    init_done  = 1'($urandom());
    temp_shift = 2'($urandom());
    for (int pc = 0; pc < NUM_PC; pc++) begin
      ref_status[pc] = $bits(ref_status_t)'({$urandom(), $urandom(), $urandom(), $urandom()});
      pc_stats[pc] =
          $bits(pc_stats_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      dlq_status[pc] = $bits(dlq_status_t)'($urandom());
    end
    ret_status = $bits(ret_status_t)'({$urandom(), $urandom(), $urandom(), $urandom()});
    pwr_state  = pwr_state_e'($urandom_range(2));
    for (int i = 0; i < 8; i++) noise[32*i+:32] = $urandom();
    err_status  = noise[$bits(err_status_t)-1:0];
    scrub_count = $urandom();
    scrub_fixed = $urandom();
    cbc_busy    = NUM_PC'($urandom());
    for (int pc = 0; pc < NUM_PC; pc++) begin
      cbc_stats[pc] = $bits(cbc_stats_t)'({$urandom(), $urandom(), $urandom(), $urandom()});
    end
  endfunction

  // merged result of a write, and whether the write is refused
  function automatic logic [31:0] merged(int index, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = lane_mask(strb) & regs[index].writable;
    return (model[index] & ~mask) | (data & mask);
  endfunction

  function automatic bit refused(int index, logic [31:0] next);
    if (regs[index].name == "PAR_CTRL") return next[3:0] < 1 || next[3:0] > 8;
    if (regs[index].name == "INIT_CTRL") return next[4:0] > 16;
    if (regs[index].name == "RET_TABLE_LEN") return next[13:0] > 8192;
    if (regs[index].name.substr(0, 2) == "TIM" && regs[index].kind == KIND_RW) begin
      return exp_pending != '0;
    end
    return 1'b0;
  endfunction

  task automatic test_reset_values();
    logic [31:0] data;
    read_all("reset");
    apb_read(12'h000, data);
    check(data === 32'h4842_4D43, "identification constant");
  endtask

  // software header offsets and reset values
  task automatic test_header(string path);
    int fd;
    int count;
    int found;
    string name;
    int unsigned offset;
    int unsigned reset;
    bit seen[string];

    fd = $fopen(path, "r");
    check(fd != 0, {"cannot open header dump ", path});
    if (fd == 0) return;
    count = 0;
    while (!$feof(
        fd
    )) begin
      found = $fscanf(fd, "%s %h %h\n", name, offset, reset);
      if (found != 3) break;
      count++;
      seen[name] = 1'b1;
      if (!by_name.exists(name)) begin
        check(1'b0, {"header register missing from the chapter: ", name});
        continue;
      end
      check(32'(regs[by_name[name]].addr) == offset, $sformatf(
            "header offset of %s 0x%03h, chapter 0x%03h", name, offset, regs[by_name[name]].addr));
      if (!regs[by_name[name]].instance_reset || DEFAULT_INSTANCE) begin
        check(reset == regs[by_name[name]].reset, $sformatf(
              "header reset of %s 0x%08h, chapter 0x%08h", name, reset, regs[by_name[name]].reset));
      end
      access (1'b0, by_addr[int'(offset)], '0, 4'h0, "at the header offset: ");
    end
    $fclose(fd);
    check(count == regs.size(), $sformatf(
          "header lists %0d registers, chapter %0d", count, regs.size()));
    foreach (regs[i])
      check(seen.exists(regs[i].name), {"chapter register missing from header: ", regs[i].name});
  endtask

  task automatic test_random_writes(int writes);
    int index;
    logic [31:0] data;
    logic [3:0] strb;

    for (int n = 0; n < writes; n++) begin
      index = $urandom_range(regs.size() - 1);
      data  = $urandom();
      strb  = 4'($urandom());
      if ($urandom_range(3) == 0) strb = 4'hF;

      // aim some writes at the legal edges of the checked fields
      if (regs[index].name == "PAR_CTRL" && $urandom_range(1) == 1)
        data[3:0] = 4'($urandom_range(9));
      if (regs[index].name == "INIT_CTRL" && $urandom_range(1) == 1)
        data[4:0] = 5'($urandom_range(17));
      if (regs[index].name == "RET_TABLE_LEN" && $urandom_range(1) == 1)
        data[13:0] = 14'($urandom_range(8194, 8190));

      // the method in effect sometimes holds the table
      if (n % 97 == 0) begin
        @(negedge clk);
        ret_status.mode = ret_mode_e'($urandom_range(3));
      end

      case (regs[index].kind)
        KIND_W1C, KIND_W1S, KIND_COMMIT: ;
        default: access (1'b1, index, data, strb);
      endcase

      if ($urandom_range(1) == 1) begin
        access (1'b0, index, '0, 4'h0, $sformatf("after write 0x%08h strobes %b: ", data, strb));
      end
      check_outputs($sformatf("random write %0d", n));
    end
    read_all("after random writes");
  endtask

  task automatic test_live_status();
    logic [31:0] data;
    for (int round = 0; round < 20; round++) begin
      @(negedge clk);
      drive_status_random();
      foreach (regs[i]) begin
        if (regs[i].kind != KIND_LIVE) continue;
        apb_read(regs[i].addr, data);
        check(data === live_value(regs[i].name), $sformatf(
              "%s read 0x%08h, expected 0x%08h", regs[i].name, data, live_value(regs[i].name)));
      end
    end
  endtask

  // every aligned address, then unaligned ones
  task automatic test_decode();
    logic [31:0] data;
    int index;
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (by_addr.exists(addr)) begin
        access (1'b0, by_addr[addr], '0, 4'h0, "decode: ");
      end else begin
        apb_read(12'(addr), data, 1'b1);
        apb_write(12'(addr), $urandom(), 4'($urandom()), 1'b1);
      end
    end
    for (int n = 0; n < 200; n++) begin
      index = $urandom_range(regs.size() - 1);
      apb_read(regs[index].addr | 12'($urandom_range(3, 1)), data, 1'b1);
      apb_write(regs[index].addr | 12'($urandom_range(3, 1)), $urandom(), 4'($urandom()), 1'b1);
    end
    read_all("after decode errors");
  endtask

  task automatic pulse_events(logic [NUM_PC-1:0] par, logic [NUM_PC-1:0] busy,
                              logic fallback = 1'b0, logic overrun = 1'b0,
                              logic [2:0] ecc = 3'b000);
    @(negedge clk);
    par_err_event = par;
    busy_timeout_event = busy;
    ret_fallback_event = fallback;
    upd_overrun_event = overrun;
    {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = ecc;
    @(negedge clk);
    par_err_event = '0;
    busy_timeout_event = '0;
    ret_fallback_event = 1'b0;
    upd_overrun_event = 1'b0;
    {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = 3'b000;
  endtask

  task automatic test_irq();
    logic [31:0] data;

    write_reg(12'h014, 32'h0000_0000);
    pulse_events(2'b01, 2'b00);
    expect_read(12'h010, 32'h1, "parity event 0");
    check(irq === 1'b0, "irq_o while disabled");

    write_reg(12'h014, 32'h0000_0001);
    repeat (2) @(negedge clk);
    check(irq === 1'b1, "irq_o after enable");

    pulse_events(2'b10, 2'b11);
    expect_read(12'h010, 32'hF, "all four events");

    // clear through one strobe lane only
    write_reg(12'h010, 32'h0000_0001, 4'b0010);
    expect_read(12'h010, 32'hF, "clear without lane 0");
    write_reg(12'h010, 32'h0000_0005);
    expect_read(12'h010, 32'hA, "clear of bits 0 and 2");
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq_o after its source is cleared");

    // set register, and the reserved bits above 8
    write_reg(12'h018, 32'hFFFF_FFF4);
    expect_read(12'h010, 32'h1FE, "set of bits 2, 4 to 8");
    expect_read(12'h018, 32'h0, "set register reads zero");
    write_reg(12'h014, 32'hFFFF_FFFF);
    expect_read(12'h014, 32'h1FF, "enable of every bit");
    write_reg(12'h010, 32'h0000_0110);
    expect_read(12'h010, 32'hEE, "clear of bits 4 and 8");
    write_reg(12'h010, 32'hFFFF_FEE0);
    expect_read(12'h010, 32'hE, "clear of bits 5 to 7");

    // error log events, each alone behind its enable
    for (int bit_index = 5; bit_index < 8; bit_index++) begin
      write_reg(12'h014, 32'h0000_0001 << bit_index);
      repeat (2) @(negedge clk);
      check(irq === 1'b0, $sformatf("irq_o with only bit %0d enabled and clear", bit_index));
      pulse_events(2'b00, 2'b00, 1'b0, 1'b0, 3'(32'h1 << (bit_index - 5)));
      expect_read(12'h010, 32'hE | (32'h1 << bit_index), $sformatf("error log event %0d", bit_index
                  ));
      check(irq === 1'b1, $sformatf("irq_o from bit %0d", bit_index));
      write_reg(12'h014, 32'h0000_01FF & ~(32'h1 << bit_index) & ~32'hF);
      repeat (2) @(negedge clk);
      check(irq === 1'b0, $sformatf("irq_o with bit %0d disabled", bit_index));
      write_reg(12'h010, 32'h0000_0001 << bit_index);
      expect_read(12'h010, 32'hE, $sformatf("clear of bit %0d", bit_index));
    end
    fork
      write_reg(12'h010, 32'h0000_00E0);
      begin
        @(negedge clk);
        @(negedge clk);
        {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = 3'b101;
        @(negedge clk);
        {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = 3'b000;
      end
    join
    expect_read(12'h010, 32'hAE, "error log events beat clear");
    write_reg(12'h010, 32'h0000_00A0);

    // retention fallback and update overrun, each alone behind its enable
    write_reg(12'h014, 32'h0000_0010);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq_o with only bit 4 enabled and clear");
    pulse_events(2'b00, 2'b00, 1'b0, 1'b1);
    expect_read(12'h010, 32'h10E, "update overrun event");
    check(irq === 1'b0, "irq_o from bit 8 while disabled");
    pulse_events(2'b00, 2'b00, 1'b1, 1'b0);
    expect_read(12'h010, 32'h11E, "retention fallback event");
    check(irq === 1'b1, "irq_o from bit 4");
    write_reg(12'h010, 32'h0000_0010);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq_o after bit 4 is cleared");
    write_reg(12'h014, 32'h0000_0100);
    repeat (2) @(negedge clk);
    check(irq === 1'b1, "irq_o after bit 8 is enabled");
    write_reg(12'h010, 32'h0000_0100, 4'b0001);
    expect_read(12'h010, 32'h10E, "clear of bit 8 without lane 1");
    write_reg(12'h010, 32'h0000_0100, 4'b0010);
    expect_read(12'h010, 32'h00E, "clear of bit 8 through lane 1");
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq_o after bit 8 is cleared");
    write_reg(12'h014, 32'h0000_011F);

    // an event in the clear's access phase wins
    fork
      write_reg(12'h010, 32'h0000_000F);
      begin
        @(negedge clk);
        @(negedge clk);
        busy_timeout_event = 2'b10;
        @(negedge clk);
        busy_timeout_event = 2'b00;
      end
    join
    expect_read(12'h010, 32'h8, "event beats clear");
    fork
      write_reg(12'h010, 32'h0000_01FF);
      begin
        @(negedge clk);
        @(negedge clk);
        ret_fallback_event = 1'b1;
        upd_overrun_event  = 1'b1;
        @(negedge clk);
        ret_fallback_event = 1'b0;
        upd_overrun_event  = 1'b0;
      end
    join
    expect_read(12'h010, 32'h110, "fallback and overrun events beat clear");

    // random events under the cycle model
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      par_err_event = 2'($urandom());
      busy_timeout_event = 2'($urandom());
      ret_fallback_event = 1'($urandom());
      upd_overrun_event = 1'($urandom());
      {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = 3'($urandom());
      if (cycle % 37 == 0) begin
        par_err_event = '0;
        busy_timeout_event = '0;
        ret_fallback_event = 1'b0;
        upd_overrun_event = 1'b0;
        {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = 3'b000;
        write_reg(12'h010, $urandom(), 4'($urandom()));
      end
      if (cycle % 53 == 0) write_reg(12'h014, $urandom());
    end
    par_err_event = '0;
    busy_timeout_event = '0;
    ret_fallback_event = 1'b0;
    upd_overrun_event = 1'b0;
    {ecc_bucket_event, ecc_ue_event, ecc_ce_event} = 3'b000;
    apb_read(12'h010, data);
    check(data === 32'(exp_status), "status after random events");
    write_reg(12'h010, 32'hFFFF_FFFF);
    write_reg(12'h014, 32'h0);
    expect_read(12'h010, 32'h0, "status after clear");
  endtask

  task automatic test_commit();
    logic [31:0] data;

    // lane 0 strobe off, no commit
    write_reg(12'h070, 32'h0000_0001, 4'b1110);
    repeat (2) @(negedge clk);
    expect_read(12'h070, 32'h0, "commit without lane 0");

    write_reg(12'h070, 32'h0000_0001);
    expect_read(12'h070, 32'h0000_0300, "pending after commit");

    // timing set is held while a commit is pending
    apb_write(12'h040, 32'hDEAD_BEEF, 4'hF, 1'b1);
    apb_write(12'h058, 32'h0012_3456, 4'h1, 1'b1);
    expect_read(12'h040, word("TIM0"), "timing write refused while pending");
    check_outputs("timing write while pending");

    // other registers stay writable
    write_reg(12'h104, 32'h0000_0123);

    @(negedge clk);
    tim_commit_done = 2'b01;
    @(negedge clk);
    tim_commit_done = 2'b00;
    expect_read(12'h070, 32'h0000_0200, "pending after done 0");
    apb_write(12'h044, 32'h0102_0304, 4'hF, 1'b1);

    // commit and done in one cycle keep the channel pending
    fork
      write_reg(12'h070, 32'h0000_0001);
      begin
        @(negedge clk);
        @(negedge clk);
        tim_commit_done = 2'b11;
        @(negedge clk);
        tim_commit_done = 2'b00;
      end
    join
    expect_read(12'h070, 32'h0000_0300, "commit beats done");
    @(negedge clk);
    tim_commit_done = 2'b11;
    @(negedge clk);
    tim_commit_done = 2'b00;
    expect_read(12'h070, 32'h0000_0000, "pending after both done");

    write_reg(12'h044, 32'h0102_0304);
    check_outputs("timing write after done");

    // back to back commits
    write_reg(12'h070, 32'hFFFF_FFFF);
    write_reg(12'h070, 32'h0000_0001);
    @(negedge clk);
    tim_commit_done = 2'b11;
    @(negedge clk);
    tim_commit_done = 2'b00;
    apb_read(12'h070, data);
    check(data === 32'h0, "pending after back to back commits");
  endtask

  // reset asserted in the middle of an access, then an access in the first cycle after it
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic err;

    write_reg(12'h040, 32'h0101_0101);
    write_reg(12'h014, 32'h0000_000F);
    write_reg(12'h018, 32'h0000_000F);
    write_reg(12'h070, 32'h0000_0001);

    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h044;
    pwdata = 32'hFFFF_FFFF;
    pstrb = 4'hF;
    #2 rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready === 1'b0, "pready_o during reset in an access");
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    reset_model();
    apb_read(12'h044, data);
    check(data === 32'h0414_0404, "TIM1 after reset in an access");
    read_all("after reset in traffic");

    // first cycle after a reset: setup in that cycle
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h000;
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready === 1'b1, "pready_o in the first access after reset");
    data = prdata;
    err  = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    check(data === 32'h4842_4D43 && !err, "first read after reset");
    reset_model();
    read_all("after reset with an immediate access");
  endtask

  // weak-row table window
  task automatic test_window();
    logic [WRT_IDX_W-1:0] first;
    wrt_entry_t entry;

    write_reg(12'h200, 32'h0);
    @(negedge clk);
    ret_status.mode = RET_NONE;

    // one entry written and read back through a fixed index
    write_reg(12'h230, 32'h0000_1234);
    write_reg(12'h234, 32'hCAFE_F00D);
    write_reg(12'h238, 32'hFFFF_FF01);
    check(exp_table[13'h1234] === 39'h01_CAFE_F00D, "entry written at a fixed index");
    read_reg(12'h230, "fixed index: ");
    write_reg(12'h234, 32'h0);
    write_reg(12'h238, 32'h0, 4'h0);
    read_reg(12'h234, "fixed index: ");
    read_reg(12'h238, "fixed index: ");

    // a write of WR_DATA1 without lane 0 keeps the held high bits
    write_reg(12'h234, 32'h1357_9BDF);
    write_reg(12'h238, 32'h0000_0000, 4'b1110);
    read_reg(12'h234, "lane 0 off: ");
    read_reg(12'h238, "lane 0 off: ");

    // auto-increment over the wrap of the index, written then read
    first = 13'h1FFD;
    write_reg(12'h230, 32'h8000_0000 | 32'(first));
    for (int n = 0; n < 6; n++) begin
      entry = $bits(wrt_entry_t)'({$urandom(), $urandom()});
      write_reg(12'h234, entry[31:0]);
      write_reg(12'h238, 32'(entry[38:32]));
      read_reg(12'h230, "auto-increment write: ");
    end
    check(window_index() == first + 13'd6, "index after six auto-increment writes");
    write_reg(12'h230, 32'h8000_0000 | 32'(first));
    for (int n = 0; n < 6; n++) begin
      read_reg(12'h234, "auto-increment read: ");
      read_reg(12'h238, "auto-increment read: ");
    end
    read_reg(12'h230, "after auto-increment reads: ");

    // WR_DATA0 accesses alone do not advance the index
    write_reg(12'h234, $urandom());
    read_reg(12'h234, "data0 only: ");
    read_reg(12'h230, "data0 only: ");

    // back to back reads and writes, random indices and strobes
    for (int n = 0; n < 300; n++) begin
      case ($urandom_range(
          4
      ))
        0: write_reg(12'h230, $urandom(), 4'($urandom()));
        1: write_reg(12'h234, $urandom(), 4'($urandom()));
        2: write_reg(12'h238, $urandom(), 4'($urandom()));
        3: read_reg(12'h234, "random window: ");
        default: read_reg(12'h238, "random window: ");
      endcase
    end

    // locked by the table mode asked for, then by the table method in effect
    for (int lock = 0; lock < 3; lock++) begin
      if (lock == 0) write_reg(12'h200, 32'h3);
      if (lock == 1) begin
        write_reg(12'h200, 32'h1);
        @(negedge clk);
        ret_status.mode = RET_TABLE;
      end
      if (lock == 2) write_reg(12'h200, 32'h3);
      check(window_locked(), "window locked");
      write_reg(12'h230, 32'h8000_0005);
      write_reg(12'h234, 32'h1111_1111);
      write_reg(12'h238, 32'h0000_0001);
      read_reg(12'h230, "locked: ");
      read_reg(12'h234, "locked: ");
      read_reg(12'h238, "locked: ");
      read_reg(12'h23C, "locked: ");
      write_reg(12'h23C, 32'h0000_0010);
      read_reg(12'h23C, "locked: ");
    end

    // the other methods leave the window open
    for (int mode = 0; mode < 3; mode++) begin
      write_reg(12'h200, 32'(mode));
      @(negedge clk);
      ret_status.mode = ret_mode_e'(2 - mode);
      check(!window_locked(), "window open");
      write_reg(12'h234, $urandom());
      write_reg(12'h238, $urandom());
      read_reg(12'h234, "open: ");
      read_reg(12'h238, "open: ");
    end
    read_all("after the window test");
  endtask

  // retention table length, clear pulse and update overrun count
  task automatic test_retention();
    write_reg(12'h23C, 32'h0000_2000);
    read_reg(12'h23C, "table length 8192: ");
    write_reg(12'h23C, 32'h0000_2001);
    write_reg(12'h23C, 32'h0000_3FFF);
    write_reg(12'h23C, 32'hFFFF_0001, 4'b0001);
    read_reg(12'h23C, "table length after a strobed write: ");
    write_reg(12'h23C, 32'h0000_0000);
    write_reg(12'h23C, 32'h0000_2000);
    write_reg(12'h23C, 32'h0000_0001, 4'b0001);
    read_reg(12'h23C, "table length after a refused strobed write: ");
    write_reg(12'h23C, 32'h0000_1FFF);
    read_reg(12'h23C, "table length 8191: ");

    // clear is a pulse from bit 31 in lane 3 only, checked by the cycle model
    write_reg(12'h214, 32'h8000_0000);
    write_reg(12'h214, 32'h8000_0000, 4'b0111);
    write_reg(12'h214, 32'h7FFF_FFFF);
    write_reg(12'h214, 32'hFFFF_FFFF, 4'b1000);
    write_reg(12'h214, 32'h8000_0000);
    read_reg(12'h214, "clear reads zero: ");

    // the overrun count saturates
    @(negedge clk);
    upd_overrun_event = 1'b1;
    repeat (65534 - int'(exp_overrun)) @(negedge clk);
    upd_overrun_event = 1'b0;
    read_reg(12'h308, "overrun count below saturation: ");
    check(exp_overrun == 16'hFFFE, $sformatf("overrun model at 0x%04h", exp_overrun));
    pulse_events(2'b00, 2'b00, 1'b0, 1'b1);
    read_reg(12'h308, "overrun count at saturation: ");
    repeat (3) pulse_events(2'b00, 2'b00, 1'b0, 1'b1);
    read_reg(12'h308, "overrun count past saturation: ");
    check(exp_overrun == 16'hFFFF, "overrun model saturated");
    write_reg(12'h308, 32'h0);
    read_reg(12'h308, "overrun count after a write: ");
    write_reg(12'h010, 32'h0000_0100);
  endtask

  // error log and scrub registers: clear pulse strobes, field widths and live views
  task automatic test_ecc();
    logic [255:0] noise;

    // the clear is a pulse from bit 0 in lane 0 only, checked by the cycle model
    write_reg(12'h24C, 32'h0000_0001);
    write_reg(12'h24C, 32'h0000_0001, 4'b1110);
    write_reg(12'h24C, 32'hFFFF_FFFE);
    write_reg(12'h24C, 32'hFFFF_FFFF, 4'b0001);
    write_reg(12'h24C, 32'h0000_0001);
    read_reg(12'h24C, "clear reads zero: ");
    check(cfg_errlog.threshold === 8'(word("ERR_BUCKET")), "threshold kept by a clear");

    // threshold and enable widths, one lane at a time
    write_reg(12'h244, 32'hFFFF_FF00);
    read_reg(12'h244, "threshold with high bits: ");
    write_reg(12'h244, 32'h0000_00A5, 4'b0010);
    read_reg(12'h244, "threshold without lane 0: ");
    write_reg(12'h244, 32'h0000_00A5, 4'b0001);
    read_reg(12'h244, "threshold through lane 0: ");
    write_reg(12'h248, 32'h1234_5678, 4'b1010);
    read_reg(12'h248, "leak through lanes 1 and 3: ");
    write_reg(12'h280, 32'hFFFF_FFFE);
    read_reg(12'h280, "scrub enable with bit 0 clear: ");
    write_reg(12'h280, 32'h0000_0001, 4'b1110);
    read_reg(12'h280, "scrub enable without lane 0: ");
    write_reg(12'h280, 32'h0000_0001, 4'b0001);
    read_reg(12'h280, "scrub enable through lane 0: ");
    write_reg(12'h284, 32'h0000_0000);
    read_reg(12'h284, "scrub interval zero: ");
    write_reg(12'h284, 32'hCAFE_0000, 4'b1100);
    read_reg(12'h284, "scrub interval through lanes 2 and 3: ");
    check_outputs("error log and scrub fields");

    // read-only views ignore writes and follow their sources
    for (int round = 0; round < 20; round++) begin
      @(negedge clk);
      for (int i = 0; i < 8; i++) noise[32*i+:32] = $urandom();
      err_status = noise[$bits(err_status_t)-1:0];
      scrub_count = $urandom();
      scrub_fixed = $urandom();
      cbc_busy = NUM_PC'($urandom());
      for (int pc = 0; pc < NUM_PC; pc++) begin
        cbc_stats[pc] = $bits(cbc_stats_t)'({$urandom(), $urandom(), $urandom(), $urandom()});
      end
      for (int addr = 'h240; addr <= 'h2BC; addr += 4) begin
        if (!by_addr.exists(addr)) continue;
        if (regs[by_addr[addr]].kind == KIND_LIVE) write_reg(12'(addr), $urandom());
        read_reg(12'(addr), $sformatf("live round %0d: ", round));
      end
    end
    err_status = '0;
    scrub_count = '0;
    scrub_fixed = '0;
    cbc_busy = '0;
    cbc_stats = '0;
    read_all("after the error log test");
    test_cbc();
  endtask

  // FLUSH and CLEAR pulse only through lane 0, and BUSY follows the pulse and both channels
  task automatic test_cbc();
    logic [31:0] data;
    for (int round = 0; round < 16; round++) begin
      cbc_busy = NUM_PC'(round % 4);
      write_reg(12'h290, 32'($urandom()), 4'($urandom()));
      read_reg(12'h290, $sformatf("cache control round %0d: ", round));
    end
    cbc_busy = '0;
    write_reg(12'h290, 32'h0000_0001, 4'b0001);
    apb_read(12'h290, data);
    check(data === 32'h0000_0100, $sformatf("CBC_CTRL right after FLUSH reads 0x%08h", data));
    apb_read(12'h290, data);
    check(data === 32'h0000_0000, $sformatf("CBC_CTRL with both caches idle reads 0x%08h", data));
    write_reg(12'h290, 32'h0000_0003, 4'b1110);
    write_reg(12'h290, 32'h0000_0002, 4'b0001);
    read_reg(12'h290, "after CLEAR: ");
  endtask

  string header_path;

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tim_commit_done = '0;
    init_done = 1'b0;
    temp_shift = '0;
    ref_status = '0;
    pc_stats = '0;
    par_err_event = '0;
    busy_timeout_event = '0;
    bus_error_expected = 1'b0;
    ret_status = '0;
    dlq_status = '0;
    ret_fallback_event = 1'b0;
    pwr_state = PWR_ACTIVE;
    upd_overrun_event = 1'b0;
    err_status = '0;
    ecc_ce_event = 1'b0;
    ecc_ue_event = 1'b0;
    ecc_bucket_event = 1'b0;
    scrub_count = '0;
    scrub_fixed = '0;
    cbc_busy = '0;
    cbc_stats = '0;
    in_transfer = 1'b0;
    table_reads = 0;
    table_writes = 0;

    // the table RAM is not reset, so it starts with noise that the model knows
    for (int i = 0; i < WRT_DEPTH; i++) begin
      table_ram[i] = $bits(wrt_entry_t)'({$urandom(), $urandom()});
      exp_table[i] = table_ram[i];
    end

    build_table();
    do_reset();

    test_reset_values();
    if (!$value$plusargs("HEADER=%s", header_path)) header_path = "build/regs/header_offsets.txt";
    test_header(header_path);
    test_random_writes(RANDOM_WRITES);
    test_live_status();
    init_done = 1'b0;
    temp_shift = '0;
    ref_status = '0;
    pc_stats = '0;
    ret_status = '0;
    dlq_status = '0;
    pwr_state = PWR_ACTIVE;
    err_status = '0;
    scrub_count = '0;
    scrub_fixed = '0;
    cbc_busy = '0;
    cbc_stats = '0;
    test_decode();
    test_window();
    test_retention();
    test_ecc();
    test_irq();
    test_commit();
    test_reset_in_traffic();

    if (errors == 0) $display("tb_regs passed, %0d checks", checks);
    else $error("tb_regs failed, %0d of %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_regs timed out");
  end

endmodule
