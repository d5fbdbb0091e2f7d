module tb_timing;
  import bhm_pkg::*;

  parameter int unsigned NUM_BANKS = 16;
  parameter int unsigned ROW_BITS = 14;
  parameter int unsigned PHASES = 8;
  parameter int unsigned PHASE_CYCLES = 12000;

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned NUM_GROUPS = NUM_BANKS / BANKS_PER_GROUP;
  localparam int NEVER = -1000000;
  localparam int DRAIN_CYCLES = 1200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  cfg_timing_t                               cfg;
  logic        [         15:0]               busy_limit;
  logic                                      dev_busy;
  row_cmd_t                                  row_cmd;
  col_cmd_t                                  col_cmd;
  logic        [NUM_BANKS-1:0]               bank_open;
  logic        [NUM_BANKS-1:0][ROW_BITS-1:0] open_row;
  logic        [NUM_BANKS-1:0]               act_ok;
  logic        [NUM_BANKS-1:0]               pre_ok;
  logic        [NUM_BANKS-1:0]               rd_ok;
  logic        [NUM_BANKS-1:0]               wr_ok;
  logic        [NUM_BANKS-1:0]               refpb_ok;
  logic        [NUM_BANKS-1:0]               bank_idle;
  logic                                      prea_ok;
  logic                                      ref_ok;
  logic                                      mrs_ok;
  logic                                      pde_ok;
  logic                                      pdx_ok;
  logic                                      sre_ok;
  logic                                      srx_ok;
  logic                                      ref_busy;
  logic        [NUM_BANKS-1:0]               refpb_busy;
  logic                                      busy_ext_valid;
  logic        [         15:0]               busy_ext_cycles;
  logic                                      busy_timeout;

  // The choice reaches the tracker from the scheduler's register a cycle later. The model
  // keeps choice times, so the readiness is compared as it is, and the bank state a cycle late.
  row_cmd_t                                  row_cmd_q;
  col_cmd_t                                  col_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_cmd_q <= '0;
      col_cmd_q <= '0;
    end else begin
      row_cmd_q <= row_cmd;
      col_cmd_q <= col_cmd;
    end
  end

  // the decode that the scheduler registers beside the commands
  logic [NUM_BANKS-1:0] row_flight_bank;
  logic                 row_flight_act;
  logic                 row_flight_pc;
  logic                 row_flight_prea;
  logic [NUM_BANKS-1:0] col_flight_bank;
  logic                 col_flight_rd;
  logic                 col_flight_wr;
  logic                 col_flight_auto;

  flight_register #(
      .NUM_BANKS(NUM_BANKS)
  ) u_flight (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .row_cmd_i (row_cmd),
      .col_cmd_i (col_cmd),
      .row_bank_o(row_flight_bank),
      .row_act_o (row_flight_act),
      .row_pc_o  (row_flight_pc),
      .row_prea_o(row_flight_prea),
      .col_bank_o(col_flight_bank),
      .col_rd_o  (col_flight_rd),
      .col_wr_o  (col_flight_wr),
      .col_auto_o(col_flight_auto)
  );

  bhm_timing #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .busy_limit_i     (busy_limit),
      .dev_busy_i       (dev_busy),
      .row_cmd_i        (row_cmd_q),
      .col_cmd_i        (col_cmd_q),
      .row_flight_bank_i(row_flight_bank),
      .row_flight_act_i (row_flight_act),
      .row_flight_pc_i  (row_flight_pc),
      .row_flight_prea_i(row_flight_prea),
      .col_flight_bank_i(col_flight_bank),
      .col_flight_rd_i  (col_flight_rd),
      .col_flight_wr_i  (col_flight_wr),
      .col_flight_auto_i(col_flight_auto),
      .bank_open_o      (bank_open),
      .open_row_o       (open_row),
      .act_ok_o         (act_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .refpb_ok_o       (refpb_ok),
      .bank_idle_o      (bank_idle),
      .prea_ok_o        (prea_ok),
      .ref_ok_o         (ref_ok),
      .mrs_ok_o         (mrs_ok),
      .pde_ok_o         (pde_ok),
      .pdx_ok_o         (pdx_ok),
      .sre_ok_o         (sre_ok),
      .srx_ok_o         (srx_ok),
      .ref_busy_o       (ref_busy),
      .refpb_busy_o     (refpb_busy),
      .busy_ext_valid_o (busy_ext_valid),
      .busy_ext_cycles_o(busy_ext_cycles),
      .busy_timeout_o   (busy_timeout)
  );

  typedef bit bool_t;

  // reference model, kept as command times
  int now;
  bit model_open[NUM_BANKS];
  int model_row[NUM_BANKS];
  bit model_auto[NUM_BANKS];
  int auto_time[NUM_BANKS];
  int act_time[NUM_BANKS];
  int pre_time[NUM_BANKS];
  int rd_time[NUM_BANKS];
  int wr_time[NUM_BANKS];
  int group_act_time[NUM_GROUPS];
  int group_rd_time[NUM_GROUPS];
  int group_wr_time[NUM_GROUPS];
  int act_history[4];
  int last_rd;
  int last_wr;
  int mrs_time;
  int pdx_time;
  int srx_time;
  int pde_time;
  int sre_time;
  bit in_power_down;
  bit in_self_refresh;
  bit all_refresh;
  int all_due;
  bit bank_refresh[NUM_BANKS];
  int bank_due[NUM_BANKS];
  bit bank_followed[NUM_BANKS];
  bit report_ext;
  int report_ext_cycles;
  bit report_timeout;
  bit expect_ext;
  int expect_ext_cycles;
  bit expect_timeout;

  // command kinds checked every cycle
  typedef enum int {
    K_ACT,
    K_PRE,
    K_RD,
    K_WR,
    K_REFPB,
    K_PREA,
    K_REF,
    K_MRS,
    K_PDE,
    K_PDX,
    K_SRE,
    K_SRX,
    K_COUNT
  } kind_e;

  bit legal_prev[K_COUNT][NUM_BANKS];
  bit idle_prev[NUM_BANKS];
  int errors;
  int lags;
  int refused;
  int issued[K_COUNT];
  int ext_seen;
  int timeouts_seen;
  int overlaps_seen;

  function automatic int group_of(int bank);
    return bank / BANKS_PER_GROUP;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic bool_t any_cmd_allowed();
    return !in_power_down && !in_self_refresh && !all_refresh &&
        now >= mrs_time + int'(cfg.tmrd) && now >= pdx_time + int'(cfg.txp) &&
        now >= srx_time + int'(cfg.txs);
  endfunction

  function automatic int earliest_pre(int b);
    int t;
    t = act_time[b] + int'(cfg.tras);
    t = max2(t, rd_time[b] + int'(cfg.trtp));
    t = max2(t, wr_time[b] + int'(cfg.wl) + 1 + int'(cfg.twr));
    return t;
  endfunction

  function automatic bool_t act_spacing_ok(int b);
    int g;
    g = group_of(b);
    for (int h = 0; h < NUM_GROUPS; h++) begin
      if (now < group_act_time[h] + int'((h == g) ? cfg.trrd_l : cfg.trrd_s)) return 1'b0;
    end
    return now >= act_history[0] + int'(cfg.tfaw);
  endfunction

  function automatic bool_t bank_precharged(int b);
    return !model_open[b] && now >= pre_time[b] + int'(cfg.trp) && !bank_refresh[b];
  endfunction

  function automatic bool_t all_precharged();
    for (int b = 0; b < NUM_BANKS; b++) if (!bank_precharged(b)) return 1'b0;
    return 1'b1;
  endfunction

  // a REFpb picked now would reach the pins before tRFCpb of one that is first due now
  function automatic bool_t refpb_first_due();
    for (int b = 0; b < NUM_BANKS; b++) if (bank_refresh[b] && now == bank_due[b] - 1) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bool_t no_refresh();
    if (all_refresh) return 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank_refresh[b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bool_t bursts_done();
    return now >= last_rd + int'(cfg.rl) + 1 && now >= last_wr + int'(cfg.wl) + 1;
  endfunction

  function automatic bool_t legal(kind_e kind, int b);
    int g;
    g = group_of(b);
    case (kind)
      K_ACT:
      return any_cmd_allowed() && bank_precharged(
          b
      ) && now >= act_time[b] + int'(cfg.trc) && act_spacing_ok(
          b
      );
      K_REFPB:
      return any_cmd_allowed() && bank_precharged(b) && act_spacing_ok(b) && !refpb_first_due();
      K_PRE: return any_cmd_allowed() && model_open[b] && !model_auto[b] && now >= earliest_pre(b);
      K_RD: begin
        if (!(any_cmd_allowed() && model_open[b] && !model_auto[b])) return 1'b0;
        if (now < act_time[b] + int'(cfg.trcd)) return 1'b0;
        for (int h = 0; h < NUM_GROUPS; h++) begin
          if (now < group_rd_time[h] + int'((h == g) ? cfg.tccd_l : cfg.tccd_s)) return 1'b0;
        end
        return now >= last_wr + int'(cfg.wl) + 1 + int'(cfg.twtr);
      end
      K_WR: begin
        if (!(any_cmd_allowed() && model_open[b] && !model_auto[b])) return 1'b0;
        if (now < act_time[b] + int'(cfg.trcd)) return 1'b0;
        for (int h = 0; h < NUM_GROUPS; h++) begin
          if (now < group_wr_time[h] + int'((h == g) ? cfg.tccd_l : cfg.tccd_s)) return 1'b0;
        end
        return now >= last_rd + int'(cfg.trtw);
      end
      K_PREA: begin
        if (!any_cmd_allowed()) return 1'b0;
        for (int c = 0; c < NUM_BANKS; c++) begin
          if (model_open[c] && now < earliest_pre(c)) return 1'b0;
        end
        return 1'b1;
      end
      K_REF, K_MRS: return any_cmd_allowed() && all_precharged() && no_refresh();
      K_PDE: begin
        for (int c = 0; c < NUM_BANKS; c++) if (model_auto[c]) return 1'b0;
        return any_cmd_allowed() && no_refresh() && bursts_done();
      end
      K_SRE: return any_cmd_allowed() && no_refresh() && bursts_done() && all_precharged();
      K_PDX: return in_power_down ? now >= pde_time + int'(cfg.tpd) : any_cmd_allowed();
      K_SRX: return in_self_refresh ? now >= sre_time + int'(cfg.tcksre) : any_cmd_allowed();
      default: return 1'b0;
    endcase
  endfunction

  function automatic bool_t dut_ok(kind_e kind, int b);
    case (kind)
      K_ACT: return act_ok[b];
      K_REFPB: return refpb_ok[b];
      K_PRE: return pre_ok[b];
      K_RD: return rd_ok[b];
      K_WR: return wr_ok[b];
      K_PREA: return prea_ok;
      K_REF: return ref_ok;
      K_MRS: return mrs_ok;
      K_PDE: return pde_ok;
      K_PDX: return pdx_ok;
      K_SRE: return sre_ok;
      K_SRX: return srx_ok;
      default: return 1'b0;
    endcase
  endfunction

  function automatic string kind_name(int k);
    kind_e kind;
    kind = kind_e'(k);
    return kind.name();
  endfunction

  function automatic bool_t per_bank(kind_e kind);
    return kind inside {K_ACT, K_PRE, K_RD, K_WR, K_REFPB};
  endfunction

  task automatic model_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      model_open[b] = 1'b0;
      model_row[b] = 0;
      model_auto[b] = 1'b0;
      auto_time[b] = NEVER;
      act_time[b] = NEVER;
      pre_time[b] = NEVER;
      rd_time[b] = NEVER;
      wr_time[b] = NEVER;
      bank_refresh[b] = 1'b0;
      bank_followed[b] = 1'b0;
      bank_due[b] = NEVER;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_act_time[g] = NEVER;
      group_rd_time[g]  = NEVER;
      group_wr_time[g]  = NEVER;
    end
    for (int i = 0; i < 4; i++) act_history[i] = NEVER;
    last_rd = NEVER;
    last_wr = NEVER;
    mrs_time = NEVER;
    pdx_time = NEVER;
    srx_time = NEVER;
    pde_time = NEVER;
    sre_time = NEVER;
    in_power_down = 1'b0;
    in_self_refresh = 1'b0;
    all_refresh = 1'b0;
    all_due = NEVER;
    report_ext = 1'b0;
    report_timeout = 1'b0;
    expect_ext = 1'b0;
    expect_timeout = 1'b0;
  endtask

  // auto-precharge closes the bank after its precharge cycle
  task automatic resolve_auto();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (model_auto[b] && now > auto_time[b]) begin
        model_auto[b] = 1'b0;
        model_open[b] = 1'b0;
        pre_time[b]   = auto_time[b];
      end
    end
  endtask

  // previous cycle's model state, which the tracker shows a cycle late
  bit prev_open[NUM_BANKS];
  bit prev_model_open[NUM_BANKS];
  bit prev_refresh[NUM_BANKS];
  bit prev_all_refresh;

  task automatic check_cycle();
    bool_t l;
    bool_t d;
    bool_t in_flight;
    bool_t channel_in_flight;
    int banks;
    // Two documented strictnesses: a channel command waits while any command is in flight,
    // and a channel command in flight holds every command.
    in_flight = row_cmd_q.op != ROW_NOP || col_cmd_q.op inside {COL_RD, COL_RDA, COL_WR, COL_WRA};
    channel_in_flight = row_cmd_q.op inside {ROW_PREA, ROW_REF, ROW_MRS, ROW_PDE, ROW_PDX, ROW_SRE,
                                             ROW_SRX};
    for (int k = 0; k < K_COUNT; k++) begin
      banks = per_bank(kind_e'(k)) ? NUM_BANKS : 1;
      for (int b = 0; b < banks; b++) begin
        l = legal(kind_e'(k), b);
        if ((!per_bank(kind_e'(k)) && in_flight) || channel_in_flight) begin
          d = dut_ok(kind_e'(k), b);
          if (d && !l) begin
            errors++;
            if (errors < 20)
              $error("cycle %0d: tracker allows illegal %s bank %0d", now, kind_name(k), b);
          end else if (d) begin
            errors++;
            if (errors < 20)
              $error("cycle %0d: %s allowed with a command in flight", now, kind_name(k));
          end
          legal_prev[k][b] = 1'b0;
          continue;
        end
        d = dut_ok(kind_e'(k), b);
        if (d && !l) begin
          errors++;
          if (errors < 20)
            $error("cycle %0d: tracker allows illegal %s bank %0d", now, kind_name(k), b);
        end else if (l && !d) begin
          if (legal_prev[k][b]) begin
            errors++;
            if (errors < 20)
              $error(
                  "cycle %0d: %s bank %0d legal for two cycles but not allowed",
                  now,
                  kind_name(
                      k
                  ),
                  b
              );
          end else begin
            lags++;
          end
        end
        legal_prev[k][b] = l;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_open[b] !== (model_open[b] || model_auto[b]) && bank_open[b] !== prev_open[b]) begin
        errors++;
        $error("cycle %0d: bank %0d open %0b, model %0b", now, b, bank_open[b], model_open[b]);
      end
      prev_open[b] = model_open[b] || model_auto[b];
      if (model_open[b] && prev_model_open[b] && open_row[b] !== ROW_BITS'(model_row[b])) begin
        errors++;
        $error("cycle %0d: bank %0d open row mismatch", now, b);
      end
      // idle: closed, past tRP and not refreshing, which the refresh engine's REFpb choice uses
      if (bank_idle[b] && !(bank_precharged(b) && !model_auto[b])) begin
        errors++;
        $error("cycle %0d: bank %0d shown idle before it is precharged", now, b);
      end else if (!bank_idle[b] && idle_prev[b] && bank_precharged(b) && !model_auto[b]) begin
        errors++;
        $error("cycle %0d: bank %0d precharged for two cycles but not shown idle", now, b);
      end
      idle_prev[b] = bank_precharged(b) && !model_auto[b];
      prev_model_open[b] = model_open[b];
      if (refpb_busy[b] !== bank_refresh[b] && refpb_busy[b] !== prev_refresh[b]) begin
        errors++;
        $error("cycle %0d: bank %0d refresh busy %0b, model %0b", now, b, refpb_busy[b],
               bank_refresh[b]);
      end
      prev_refresh[b] = bank_refresh[b];
    end
    if (ref_busy !== all_refresh && ref_busy !== prev_all_refresh) begin
      errors++;
      $error("cycle %0d: ref busy %0b, model %0b", now, ref_busy, all_refresh);
    end
    prev_all_refresh = all_refresh;
    if (busy_ext_valid !== expect_ext || (expect_ext && busy_ext_cycles != 16'(expect_ext_cycles))) begin
      errors++;
      $error("cycle %0d: busy extension %0b/%0d, model %0b/%0d", now, busy_ext_valid,
             busy_ext_cycles, expect_ext, expect_ext_cycles);
    end
    if (busy_timeout !== expect_timeout) begin
      errors++;
      $error("cycle %0d: busy timeout %0b, model %0b", now, busy_timeout, expect_timeout);
    end
    if (busy_ext_valid) ext_seen++;
    if (busy_timeout) timeouts_seen++;
  endtask

  // refresh ends are decided with this cycle's busy input, each refresh by its own count
  task automatic end_one(int due, bit followed, inout bit active, inout bit ended,
                         inout int longest, inout bit timeout);
    int ext;
    bit held;
    if (!active || now < due - 1) return;
    // busy follows the REF on the pins, PHY_PORT_LATENCY cycles after the choice, and the
    // count starts one cycle ahead of tRFC
    ext  = now - (due - 1);
    // busy of a later REFpb can still extend this one until tRFCpb has passed at the pins
    held = followed && ext < int'(PHY_PORT_LATENCY) + 1;
    if ((!dev_busy && !held) || ext >= int'(busy_limit) + int'(PHY_PORT_LATENCY) + 1) begin
      active  = 1'b0;
      ended   = 1'b1;
      longest = max2(longest, ext);
      timeout = timeout || dev_busy;
    end
  endtask

  task automatic model_refresh_end();
    bit ended;
    bit timeout;
    bit still_due;
    int longest;

    // reports trail the end by two cycles
    expect_ext = report_ext;
    expect_ext_cycles = report_ext_cycles;
    expect_timeout = report_timeout;

    ended = 1'b0;
    timeout = 1'b0;
    longest = 0;
    end_one(all_due, 1'b0, all_refresh, ended, longest, timeout);
    for (int b = 0; b < NUM_BANKS; b++)
      end_one(bank_due[b], bank_followed[b], bank_refresh[b], ended, longest, timeout);

    // a timeout that leaves a later refresh running
    still_due = all_refresh && now >= all_due - 1;
    for (int b = 0; b < NUM_BANKS; b++)
      if (bank_refresh[b] && now >= bank_due[b] - 1) still_due = 1;
    if (timeout && still_due) overlaps_seen++;

    report_ext = ended && longest > int'(PHY_PORT_LATENCY) + 1;
    report_ext_cycles = longest - int'(PHY_PORT_LATENCY) - 1;
    report_timeout = timeout;
  endtask

  // a REFpb of another bank reaches the tracker a cycle after its choice, in time for the
  // refresh ends of the next cycle
  task automatic note_followed(row_cmd_t r);
    if (r.op != ROW_REFPB) return;
    for (int b = 0; b < NUM_BANKS; b++)
      if (b != int'(r.bank) && bank_refresh[b]) bank_followed[b] = 1'b1;
  endtask

  task automatic note_activation(int b);
    group_act_time[group_of(b)] = now;
    for (int i = 0; i < 3; i++) act_history[i] = act_history[i+1];
    act_history[3] = now;
  endtask

  task automatic model_apply(row_cmd_t r, col_cmd_t c);
    int b;
    b = int'(r.bank);
    case (r.op)
      ROW_ACT: begin
        model_open[b] = 1'b1;
        model_row[b]  = int'(r.row);
        act_time[b]   = now;
        note_activation(b);
      end
      ROW_PRE: begin
        model_open[b] = 1'b0;
        pre_time[b]   = now;
      end
      ROW_PREA: begin
        // tRP runs on every bank, open or not
        for (int x = 0; x < NUM_BANKS; x++) begin
          model_open[x] = 1'b0;
          model_auto[x] = 1'b0;
          pre_time[x]   = now;
        end
      end
      ROW_REF: begin
        all_refresh = 1'b1;
        all_due = now + int'(cfg.trfc);
      end
      ROW_REFPB: begin
        bank_refresh[b] = 1'b1;
        bank_due[b] = now + int'(cfg.trfcpb);
        bank_followed[b] = 1'b0;
        note_activation(b);
      end
      ROW_MRS: mrs_time = now;
      ROW_PDE: begin
        in_power_down = 1'b1;
        pde_time = now;
      end
      ROW_PDX: begin
        in_power_down = 1'b0;
        pdx_time = now;
      end
      ROW_SRE: begin
        in_self_refresh = 1'b1;
        sre_time = now;
      end
      ROW_SRX: begin
        in_self_refresh = 1'b0;
        srx_time = now;
      end
      default: ;
    endcase

    b = int'(c.bank);
    if (c.op inside {COL_RD, COL_RDA}) begin
      rd_time[b] = now;
      group_rd_time[group_of(b)] = now;
      last_rd = now;
    end
    if (c.op inside {COL_WR, COL_WRA}) begin
      wr_time[b] = now;
      group_wr_time[group_of(b)] = now;
      last_wr = now;
    end
    if (c.op inside {COL_RDA, COL_WRA}) begin
      model_auto[b] = 1'b1;
      auto_time[b]  = max2(earliest_pre(b), now + 1);
    end
  endtask

  // stimulus
  // closing spells let every bank close, so the all-bank commands get their turn
  bit closing;

  function automatic row_op_e random_row_op();
    int p;
    p = $urandom_range(999);
    if (closing && !in_power_down && !in_self_refresh) begin
      if (p < 200) return ROW_PRE;
      if (p < 300) return ROW_PREA;
      if (p < 500) return ROW_REF;
      if (p < 600) return ROW_MRS;
      if (p < 700) return ROW_SRE;
      if (p < 750) return ROW_PDE;
      if (p < 800) return ROW_REFPB;
      return ROW_NOP;
    end
    if (in_power_down) return (p < 150) ? ROW_PDX : (p < 170 ? ROW_SRX : ROW_NOP);
    if (in_self_refresh) return (p < 100) ? ROW_SRX : (p < 120 ? ROW_PDX : ROW_NOP);
    if (p < 350) return ROW_ACT;
    if (p < 500) return ROW_PRE;
    if (p < 530) return ROW_PREA;
    if (p < 545) return ROW_REF;
    if (p < 610) return ROW_REFPB;
    if (p < 620) return ROW_MRS;
    if (p < 630) return ROW_PDE;
    if (p < 640) return ROW_PDX;
    if (p < 645) return ROW_SRE;
    if (p < 655) return ROW_SRX;
    return ROW_NOP;
  endfunction

  function automatic col_op_e random_col_op();
    int p;
    p = $urandom_range(999);
    if (p < 350) return COL_RD;
    if (p < 400) return COL_RDA;
    if (p < 650) return COL_WR;
    if (p < 700) return COL_WRA;
    return COL_NOP;
  endfunction

  function automatic bool_t row_allowed(row_cmd_t r);
    case (r.op)
      ROW_ACT:   return act_ok[r.bank[BANK_W-1:0]];
      ROW_PRE:   return pre_ok[r.bank[BANK_W-1:0]];
      ROW_REFPB: return refpb_ok[r.bank[BANK_W-1:0]];
      ROW_PREA:  return prea_ok;
      ROW_REF:   return ref_ok;
      ROW_MRS:   return mrs_ok;
      ROW_PDE:   return pde_ok;
      ROW_PDX:   return pdx_ok;
      ROW_SRE:   return sre_ok;
      ROW_SRX:   return srx_ok;
      default:   return 1'b1;
    endcase
  endfunction

  function automatic bool_t col_allowed(col_cmd_t c);
    case (c.op)
      COL_RD, COL_RDA: return rd_ok[c.bank[BANK_W-1:0]];
      COL_WR, COL_WRA: return wr_ok[c.bank[BANK_W-1:0]];
      default: return 1'b1;
    endcase
  endfunction

  task automatic pick_commands(bit quiet, output row_cmd_t r, output col_cmd_t c);
    r = '0;
    c = '0;

    // leave low-power states while draining, so the next set starts from a known state
    if (quiet) begin
      if (in_power_down && pdx_ok) r.op = ROW_PDX;
      if (in_self_refresh && srx_ok) r.op = ROW_SRX;
      r.par = row_parity(r);
      return;
    end

    // a few attempts per slot; refused ones are what the tracker must block
    for (int attempt = 0; attempt < 3; attempt++) begin
      row_cmd_t t;
      t = '0;
      t.op = random_row_op();
      t.bank = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
      t.row = MAX_ROW_W'($urandom_range((1 << ROW_BITS) - 1));
      if (t.op == ROW_MRS) t.bank = MAX_BANK_W'($urandom_range(15));
      if (!(t.op inside {ROW_ACT, ROW_PRE, ROW_REFPB, ROW_MRS})) t.bank = '0;
      if (t.op != ROW_ACT && t.op != ROW_MRS) t.row = '0;
      if (t.op == ROW_MRS) t.row = MAX_ROW_W'($urandom_range(255));
      if (t.op == ROW_NOP) break;
      if (row_allowed(t)) begin
        r = t;
        break;
      end
      refused++;
    end

    for (int attempt = 0; attempt < 3; attempt++) begin
      col_cmd_t t;
      t = '0;
      t.op = random_col_op();
      t.bank = MAX_BANK_W'($urandom_range(NUM_BANKS - 1));
      t.col = COL_W'($urandom_range(63));
      if (t.op == COL_NOP) break;
      // row commands that would change this cycle's column legality
      if (r.op inside {ROW_PREA, ROW_PDE, ROW_SRE}) break;
      if (r.op inside {ROW_ACT, ROW_PRE, ROW_REFPB} && r.bank == t.bank) continue;
      if (col_allowed(t)) begin
        c = t;
        break;
      end
      refused++;
    end
    r.par = row_parity(r);
    c.par = col_parity(c);
  endtask

  function automatic cfg_timing_t random_timing();
    cfg_timing_t t;
    t = TIMING_DEFAULT;
    t.trcd = 8'($urandom_range(1, 14));
    t.trp = 8'($urandom_range(1, 10));
    t.tras = 8'($urandom_range(1, 20));
    t.trc = 8'($urandom_range(1, 30));
    t.trrd_l = 8'($urandom_range(1, 8));
    t.trrd_s = 8'($urandom_range(1, 8));
    t.tfaw = 8'($urandom_range(1, 30));
    t.twtr = 8'($urandom_range(1, 6));
    t.twr = 8'($urandom_range(1, 10));
    t.trtp = 8'($urandom_range(1, 5));
    t.tccd_l = 8'($urandom_range(1, 4));
    t.tccd_s = 8'($urandom_range(1, 4));
    t.trtw = 8'($urandom_range(1, 9));
    t.rl = 8'($urandom_range(1, 12));
    t.wl = 8'($urandom_range(1, 6));
    t.tmrd = 8'($urandom_range(1, 6));
    t.trfc = 10'($urandom_range(4, 80));
    t.trfcpb = 10'($urandom_range(4, 40));
    t.txp = 8'($urandom_range(1, 6));
    t.txs = 10'($urandom_range(1, 80));
    t.tpd = 8'($urandom_range(1, 4));
    t.tcksre = 8'($urandom_range(1, 4));
    return t;
  endfunction

  // busy comes in runs, some longer than the limit
  int busy_run;

  task automatic drive_busy();
    if (busy_run > 0) begin
      busy_run--;
      dev_busy = 1'b1;
    end else begin
      dev_busy = 1'b0;
      if ($urandom_range(99) < 3) busy_run = $urandom_range(1, 3 * int'(busy_limit) + 4);
    end
  endtask

  initial begin
    row_cmd_t r;
    col_cmd_t c;
    bit quiet;

    errors = 0;
    lags = 0;
    refused = 0;
    ext_seen = 0;
    timeouts_seen = 0;
    overlaps_seen = 0;
    busy_run = 0;
    closing = 1'b0;
    for (int k = 0; k < K_COUNT; k++) begin
      issued[k] = 0;
      for (int b = 0; b < NUM_BANKS; b++) legal_prev[k][b] = 1'b0;
    end
    cfg = TIMING_DEFAULT;
    busy_limit = 16'd20;
    dev_busy = 1'b0;
    row_cmd = '0;
    col_cmd = '0;
    now = 0;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase > 0) cfg = random_timing();
      busy_limit = 16'($urandom_range(0, 24));
      for (int cycle = 0; cycle < PHASE_CYCLES + DRAIN_CYCLES; cycle++) begin
        @(negedge clk);
        quiet = cycle >= PHASE_CYCLES;
        if (cycle % 300 == 0) closing = $urandom_range(99) < 30;
        resolve_auto();
        check_cycle();
        if (quiet) busy_run = 0;
        drive_busy();
        pick_commands(quiet, r, c);
        row_cmd = r;
        col_cmd = c;
        @(posedge clk);
        #0.1;
        model_refresh_end();
        model_apply(r, c);
        note_followed(r);
        case (r.op)
          ROW_ACT:   issued[K_ACT]++;
          ROW_PRE:   issued[K_PRE]++;
          ROW_PREA:  issued[K_PREA]++;
          ROW_REF:   issued[K_REF]++;
          ROW_REFPB: issued[K_REFPB]++;
          ROW_MRS:   issued[K_MRS]++;
          ROW_PDE:   issued[K_PDE]++;
          ROW_PDX:   issued[K_PDX]++;
          ROW_SRE:   issued[K_SRE]++;
          ROW_SRX:   issued[K_SRX]++;
          default:   ;
        endcase
        if (c.op inside {COL_RD, COL_RDA}) issued[K_RD]++;
        if (c.op inside {COL_WR, COL_WRA}) issued[K_WR]++;
        now++;
      end
    end

    for (int k = 0; k < K_COUNT; k++) begin
      $display("tb_timing: %s issued %0d", kind_name(k), issued[k]);
      if (issued[k] < 5) begin
        errors++;
        $error("command %s issued only %0d times", kind_name(k), issued[k]);
      end
    end
    $display("tb_timing: refused %0d attempts, %0d one-cycle lags, %0d extensions, %0d timeouts",
             refused, lags, ext_seen, timeouts_seen);
    $display("tb_timing: %0d timeouts with a later refresh still running", overlaps_seen);
    if (ext_seen == 0 || timeouts_seen == 0 || overlaps_seen == 0) begin
      errors++;
      $error("busy extension, timeout or overlapping refresh never exercised");
    end
    if (errors != 0) $error("tb_timing: FAILED with %0d errors", errors);
    else $display("tb_timing: PASSED");
    $finish;
  end

endmodule
