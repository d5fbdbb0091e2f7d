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
    KIND_ABSENT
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
    add("VERSION", 'h004, KIND_RO, 32'h0000_0100, '0);
    add("PARAMS", 'h008, KIND_RO, {
        4'd0, 4'(NUM_PC), 1'b0, 7'(QUEUE_DEPTH), 3'd0, 5'(ROW_BITS), 2'd0, 6'(NUM_BANKS)}, '0,
        1'b1);
    add("STATUS", 'h00C, KIND_LIVE, '0, '0);
    add("IRQ_STATUS", 'h010, KIND_W1C, '0, 32'h0000_000F);
    add("IRQ_ENABLE", 'h014, KIND_RW, '0, 32'h0000_000F);
    add("IRQ_SET", 'h018, KIND_W1S, '0, 32'h0000_000F);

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
    add("PAR_REPLAY_PC0", 'h148, KIND_ABSENT, '0, '0);
    add("PAR_REPLAY_PC1", 'h14C, KIND_ABSENT, '0, '0);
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

    // later units, present in the map and absent in the logic
    add("RET_CTRL", 'h200, KIND_ABSENT, '0, '0);
    add("RET_WINDOW", 'h204, KIND_ABSENT, '0, '0);
    add("RET_URGENT", 'h208, KIND_ABSENT, '0, '0);
    add("RET_EXIT", 'h20C, KIND_ABSENT, '0, '0);
    add("RET_WHEEL", 'h210, KIND_ABSENT, '0, '0);
    add("RET_STATUS", 'h214, KIND_ABSENT, '0, '0);
    add("RET_COUNT0", 'h218, KIND_ABSENT, '0, '0);
    add("RET_COUNT1", 'h21C, KIND_ABSENT, '0, '0);
    add("RET_COUNT2", 'h220, KIND_ABSENT, '0, '0);
    add("WR_ADDR", 'h230, KIND_ABSENT, '0, '0);
    add("WR_DATA0", 'h234, KIND_ABSENT, '0, '0);
    add("WR_DATA1", 'h238, KIND_ABSENT, '0, '0);
    add("ERR_COUNT", 'h240, KIND_ABSENT, '0, '0);
    add("ERR_BUCKET", 'h244, KIND_ABSENT, '0, '0);
    add("ERR_LEAK", 'h248, KIND_ABSENT, '0, '0);
    add("ERR_CLEAR", 'h24C, KIND_ABSENT, '0, '0);
    add("ERR_CE_FIRST_ADDR", 'h250, KIND_ABSENT, '0, '0);
    add("ERR_CE_FIRST_SYND", 'h254, KIND_ABSENT, '0, '0);
    add("ERR_CE_LAST_ADDR", 'h258, KIND_ABSENT, '0, '0);
    add("ERR_CE_LAST_SYND", 'h25C, KIND_ABSENT, '0, '0);
    add("ERR_UE_FIRST_ADDR", 'h260, KIND_ABSENT, '0, '0);
    add("ERR_UE_FIRST_SYND", 'h264, KIND_ABSENT, '0, '0);
    add("ERR_UE_LAST_ADDR", 'h268, KIND_ABSENT, '0, '0);
    add("ERR_UE_LAST_SYND", 'h26C, KIND_ABSENT, '0, '0);
    add("SCRUB_CTRL", 'h280, KIND_ABSENT, '0, '0);
    add("SCRUB_INTERVAL", 'h284, KIND_ABSENT, '0, '0);
    add("PWR_CTRL", 'h2C0, KIND_ABSENT, '0, '0);
    add("PWR_PD_IDLE", 'h2C4, KIND_ABSENT, '0, '0);
    add("PWR_SR_IDLE", 'h2C8, KIND_ABSENT, '0, '0);
    add("PWR_STATE", 'h2CC, KIND_ABSENT, '0, '0);
    add("UPD_WINDOW", 'h300, KIND_ABSENT, '0, '0);
    add("UPD_INTERVAL", 'h304, KIND_ABSENT, '0, '0);
    add("UPD_OVERRUN", 'h308, KIND_ABSENT, '0, '0);
  endfunction

  // final reset values of the registers that read zero in this release
  function automatic logic [31:0] documented_reset(string name);
    case (name)
      "RET_WINDOW": return 32'h0000_61A8;
      "RET_URGENT": return 32'h0000_186A;
      "RET_EXIT": return 32'h0000_0002;
      "RET_WHEEL": return 32'h0000_061A;
      "ERR_BUCKET": return 32'h0000_0008;
      "ERR_LEAK": return 32'h17D7_8400;
      "SCRUB_INTERVAL": return 32'h0000_0400;
      "PWR_PD_IDLE": return 32'h0000_0040;
      "PWR_SR_IDLE": return 32'h0006_1A80;
      "UPD_WINDOW": return 32'h0000_0190;
      default: return regs[by_name[name]].reset;
    endcase
  endfunction

  // reference models of the irq and commit logic, cycle by cycle
  logic [3:0] exp_status;
  logic [3:0] exp_enable;
  logic exp_irq;
  logic exp_commit;
  logic [NUM_PC-1:0] exp_pending;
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
    end else begin
      logic [3:0] set;
      logic [3:0] clear;
      logic [3:0] lane0;
      logic access;

      access = psel && penable && pwrite && !bus_error_expected;
      lane0 = {4{pstrb[0]}};
      set = {busy_timeout_event, par_err_event};
      clear = '0;
      if (access && paddr == 12'h018) set |= pwdata[3:0] & lane0;
      if (access && paddr == 12'h010) clear = pwdata[3:0] & lane0;
      if (access && paddr == 12'h014) exp_enable <= (exp_enable & ~lane0) | (pwdata[3:0] & lane0);
      exp_status <= (exp_status & ~clear) | set;
      exp_irq <= |(exp_status & exp_enable);

      exp_commit <= access && paddr == 12'h070 && pwdata[0] && pstrb[0];
      if (access && paddr == 12'h070 && pwdata[0] && pstrb[0]) exp_pending <= '1;
      else exp_pending <= exp_pending & ~tim_commit_done;
    end
  end

  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      check(irq === exp_irq, $sformatf("irq_o %b, expected %b", irq, exp_irq));
      check(tim_commit === exp_commit, $sformatf(
            "tim_commit_o %b, expected %b", tim_commit, exp_commit));
    end else begin
      check(pready === 1'b0, "pready_o high in reset");
    end
  end

  // APB4 bus-functional model
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                            input bit expect_error = 1'b0);
    @(negedge clk);
    bus_error_expected = expect_error;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : $urandom();
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready === 1'b1, $sformatf("pready_o low in the access phase at 0x%03h", addr));
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    check(err === expect_error, $sformatf(
          "%s 0x%03h: pslverr %b, expected %b", write ? "write" : "read", addr, err, expect_error));
    if (err) check(rdata === '0, $sformatf("read data 0x%08h with pslverr at 0x%03h", rdata, addr));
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

  // write through the model: refused writes expect pslverr and leave the model alone
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    int index;
    logic [31:0] next;
    bit bad;
    if (!by_addr.exists(int'(addr))) begin
      apb_write(addr, data, strb, 1'b1);
      return;
    end
    index = by_addr[int'(addr)];
    if (regs[index].kind == KIND_RW) begin
      next = merged(index, data, strb);
      bad  = refused(index, next);
      apb_write(addr, data, strb, bad);
      if (!bad) model[index] = next;
    end else begin
      apb_write(addr, data, strb);
    end
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === expected, $sformatf(
          "%s at 0x%03h: read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // value a register should read, from the model and the tb's own inputs
  function automatic logic [31:0] live_value(string name);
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
  endtask

  task automatic read_all(string when);
    logic [31:0] data;
    foreach (regs[i]) begin
      apb_read(regs[i].addr, data);
      check(data === expected_value(i), $sformatf(
            "%s: %s read 0x%08h, expected 0x%08h", when, regs[i].name, data, expected_value(i)));
    end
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
    init_done  = 1'($urandom());
    temp_shift = 2'($urandom());
    for (int pc = 0; pc < NUM_PC; pc++) begin
      ref_status[pc] = $bits(ref_status_t)'({$urandom(), $urandom(), $urandom(), $urandom()});
      pc_stats[pc]   = $bits(pc_stats_t)'({$urandom(), $urandom(), $urandom(), $urandom()});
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
    if (regs[index].name.substr(0, 2) == "TIM" && regs[index].kind == KIND_RW) begin
      return exp_pending != '0;
    end
    return 1'b0;
  endfunction

  task automatic test_reset_values();
    logic [31:0] data;
    read_all("reset");
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_ABSENT) continue;
      if (regs[i].instance_reset && !DEFAULT_INSTANCE) continue;
      check(regs[i].reset === documented_reset(regs[i].name), {"reset table ", regs[i].name});
    end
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
    logic [31:0] data;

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
        check(reset == documented_reset(name), $sformatf(
              "header reset of %s 0x%08h, chapter 0x%08h", name, reset, documented_reset(name)));
      end
      apb_read(12'(offset), data);
      if (regs[by_name[name]].kind != KIND_ABSENT) begin
        check(data === expected_value(by_name[name]), $sformatf(
              "%s at header offset 0x%03h read 0x%08h", name, offset, data));
      end else begin
        check(data === '0, $sformatf("%s at header offset 0x%03h read 0x%08h", name, offset, data));
      end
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
    logic [31:0] next;
    bit bad;
    logic [31:0] readback;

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

      case (regs[index].kind)
        KIND_RW: begin
          next = merged(index, data, strb);
          bad  = refused(index, next);
          apb_write(regs[index].addr, data, strb, bad);
          if (!bad) model[index] = next;
        end
        KIND_RO, KIND_LIVE, KIND_ABSENT: apb_write(regs[index].addr, data, strb);
        default: ;
      endcase

      if ($urandom_range(1) == 1) begin
        apb_read(regs[index].addr, readback);
        check(readback === expected_value(index), $sformatf(
              "%s after write 0x%08h strobes %b: read 0x%08h, expected 0x%08h",
              regs[index].name,
              data,
              strb,
              readback,
              expected_value(
                  index
              )
              ));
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
        apb_read(12'(addr), data);
        if (regs[by_addr[addr]].kind == KIND_ABSENT)
          check(data === '0, {"absent register ", regs[by_addr[addr]].name});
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

  task automatic pulse_events(logic [NUM_PC-1:0] par, logic [NUM_PC-1:0] busy);
    @(negedge clk);
    par_err_event = par;
    busy_timeout_event = busy;
    @(negedge clk);
    par_err_event = '0;
    busy_timeout_event = '0;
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

    // set register and later-source bits
    write_reg(12'h018, 32'h0000_01F4);
    expect_read(12'h010, 32'hE, "set of bit 2 and later sources");
    expect_read(12'h018, 32'h0, "set register reads zero");
    write_reg(12'h014, 32'h0000_01FF);
    expect_read(12'h014, 32'hF, "enable of later sources");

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

    // random events under the cycle model
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      par_err_event = 2'($urandom());
      busy_timeout_event = 2'($urandom());
      if (cycle % 37 == 0) begin
        par_err_event = '0;
        busy_timeout_event = '0;
        write_reg(12'h010, $urandom(), 4'($urandom()));
      end
      if (cycle % 53 == 0) write_reg(12'h014, $urandom());
    end
    par_err_event = '0;
    busy_timeout_event = '0;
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

    build_table();
    do_reset();

    test_reset_values();
    if (!$value$plusargs("HEADER=%s", header_path)) header_path = "build/regs/header_offsets.txt";
    test_header(header_path);
    test_random_writes(RANDOM_WRITES);
    test_live_status();
    init_done  = 1'b0;
    temp_shift = '0;
    ref_status = '0;
    pc_stats   = '0;
    test_decode();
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
