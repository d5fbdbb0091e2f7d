`include "bhm_assert.svh"

module bhm_dev_model
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14,
    parameter int unsigned PC        = 0
) (
    input  logic                       clk_i,
    input  row_cmd_t                   row_cmd_i,
    input  col_cmd_t                   col_cmd_i,
    input  logic     [    BURST_W-1:0] wdata_i,
    input  logic     [BURST_BYTES-1:0] wben_i,
    output logic     [    BURST_W-1:0] rdata_o,
    output logic                       rvalid_o,
    output logic                       par_err_o,
    input  logic                       par_clear_i,
    output logic                       busy_o,
    output logic     [            3:0] sb_data_o,
    output logic                       sb_strobe_o
);

  localparam int unsigned PAR_LAT_DEFAULT = 4;
  localparam int unsigned MODE_REGS = 16;
  localparam logic [BURST_W-1:0] CLOSED_READ = {(BURST_W / 32) {32'hdead_beef}};

  `BHM_ASSERT_INIT(NumBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)
  `BHM_ASSERT_INIT(RowBitsLegal, ROW_BITS >= 13 && ROW_BITS <= 16)
  `BHM_ASSERT_INIT(PcLegal, PC < NUM_PC)

  typedef enum logic [1:0] {
    BANK_IDLE,
    BANK_ACTIVE,
    BANK_CLOSING
  } bank_state_e;

  typedef enum logic [1:0] {
    POWER_ACTIVE,
    POWER_DOWN,
    POWER_SELF_REFRESH
  } power_state_e;

  bhm_dev_timing #(
      .NUM_BANKS(NUM_BANKS),
      .PC       (PC)
  ) u_timing ();

  bhm_dev_store #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS),
      .PC       (PC)
  ) u_store ();

  // device state
  longint now = 0;
  longint age = 0;
  int unsigned temp_rate = 1;
  bank_state_e bank_state[NUM_BANKS] = '{default: BANK_IDLE};
  int unsigned open_row[NUM_BANKS] = '{default: 0};
  longint close_time[NUM_BANKS] = '{default: 0};
  power_state_e power = POWER_ACTIVE;
  logic [7:0] mode_reg[MODE_REGS] = '{default: '0};

  // parity front end
  bit ignoring = 1'b0;
  bit inject_armed = 1'b0;
  int unsigned par_lat = PAR_LAT_DEFAULT;
  longint par_due[$];
  int unsigned parity_failures = 0;
  int unsigned injected_count = 0;
  int unsigned clear_pulses = 0;

  // parity injection: chosen cycles, the n-th command of a kind, or a random rate
  typedef struct {
    longint when;
    string  how;
  } inject_cycle_t;

  typedef struct {
    longint                 cycle;
    row_cmd_t               row;
    col_cmd_t               col;
    logic [BURST_W-1:0]     data;
    logic [BURST_BYTES-1:0] enables;
  } pin_cycle_t;

  inject_cycle_t inject_cycles[$];
  string trigger_kind = "";
  string trigger_how = "";
  int unsigned trigger_left = 0;
  bit trigger_wait_clear = 1'b0;
  int unsigned random_ppm = 0;
  bit random_idle = 1'b0;
  pin_cycle_t injected_log[$];
  pin_cycle_t ignored_log[$];
  int unsigned ignored_reads = 0;
  int unsigned ignored_writes = 0;

  // read return, in command order
  longint read_due[$];
  logic [BURST_W-1:0] read_data[$];

  // read-path upsets, each applied to the next read of its burst only
  logic [BURST_W-1:0] transient_flips[longint unsigned];
  longint transient_read_at[longint unsigned];
  int unsigned transient_applied = 0;
  int unsigned sticky_applied = 0;

  // refresh busy extension
  longint busy_until = -1;
  int unsigned busy_next = 0;
  int unsigned busy_limit = REFRESH_DEFAULT.busy_limit;
  int unsigned busy_timeouts = 0;

  // busy held this many cycles past tRFC or tRFCpb on every refresh, 0 for none
  int unsigned busy_past_ref = 0;
  int unsigned busy_past_refpb = 0;

  bit expect_errors = 1'b0;
  int unsigned violation_count = 0;

  initial begin
    rdata_o   = '0;
    rvalid_o  = 1'b0;
    par_err_o = 1'b0;
    busy_o    = 1'b0;
  end

  // base die
  bhm_base_die #(
      .NUM_BANKS(NUM_BANKS),
      .PC       (PC)
  ) u_base_die (
      .clk_i      (clk_i),
      .sb_data_o  (sb_data_o),
      .sb_strobe_o(sb_strobe_o)
  );

  // a weak row that the base die refreshes under busy costs one row cycle
  int unsigned append_cycles = TIMING_DEFAULT.trc;
  int unsigned weak_population = 0;

  function automatic void report(string message);
    violation_count++;
    if (expect_errors) $display("dev pc%0d: expected violation: %s", PC, message);
    else $error("dev pc%0d: %s", PC, message);
  endfunction

  function automatic void illegal(string message);
    report($sformatf("illegal: %s at cycle %0d", message, now));
  endfunction

  function automatic string row_name(row_op_e op);
    case (op)
      ROW_NOP:   return "NOP";
      ROW_ACT:   return "ACT";
      ROW_PRE:   return "PRE";
      ROW_PREA:  return "PREA";
      ROW_REF:   return "REF";
      ROW_REFPB: return "REFpb";
      ROW_MRS:   return "MRS";
      ROW_PDE:   return "PDE";
      ROW_PDX:   return "PDX";
      ROW_SRE:   return "SRE";
      ROW_SRX:   return "SRX";
      default:   return $sformatf("row op %0d", op);
    endcase
  endfunction

  function automatic string col_name(col_op_e op);
    case (op)
      COL_NOP: return "column NOP";
      COL_RD:  return "RD";
      COL_RDA: return "RDA";
      COL_WR:  return "WR";
      COL_WRA: return "WRA";
      default: return $sformatf("column op %0d", op);
    endcase
  endfunction

  function automatic bit any_bank_open(output int unsigned first);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_state[b] != BANK_IDLE) begin
        first = b;
        return 1'b1;
      end
    end
    first = 0;
    return 1'b0;
  endfunction

  function automatic void close_bank(int unsigned bank, longint when);
    u_store.row_close(bank, age);
    u_timing.note_pre(bank, when);
    bank_state[bank] = BANK_IDLE;
  endfunction

  // auto-precharges that are due this cycle
  function automatic void settle_banks();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_state[b] == BANK_CLOSING && close_time[b] <= now) begin
        u_store.row_close(b, age);
        bank_state[b] = BANK_IDLE;
      end
    end
  endfunction

  // The refresh ends at tRFC once busy is low, or at the busy timeout. Busy is shared by the
  // lane, so a refresh issued while it is high runs until it falls, and busy that grows now
  // keeps every refresh still running.
  function automatic longint refresh_end(int unsigned base, int unsigned past);
    longint finish;
    longint limit;
    if (past != 0 && base + past > busy_next) busy_next = base + past;
    if (busy_next != 0) begin
      if (now + longint'(busy_next) > busy_until) begin
        busy_until = now + longint'(busy_next);
        u_timing.stretch_refreshes(now, busy_until);
      end
      if (longint'(busy_next) + 1 > longint'(base) + longint'(busy_limit)) begin
        busy_timeouts++;
        $display("dev pc%0d: busy held past the timeout of the refresh at cycle %0d", PC, now);
      end
      busy_next = 0;
    end
    finish = now + longint'(base);
    limit  = finish + longint'(busy_limit);
    if (busy_until + 1 > finish) finish = busy_until + 1;
    return finish < limit ? finish : limit;
  endfunction

  // record checks on every cycle, executed or not
  function automatic bit check_records();
    bit failed;
    failed = 1'b0;
    if ($isunknown(row_cmd_i) || $isunknown(col_cmd_i)) begin
      report($sformatf("record: unknown bits in a command record at cycle %0d", now));
      return 1'b1;
    end
    if (^row_cmd_i) begin
      report($sformatf(
             "parity: row record %s at cycle %0d has bad parity", row_name(row_cmd_i.op), now));
      failed = 1'b1;
    end
    if (^col_cmd_i) begin
      report($sformatf(
             "parity: column record %s at cycle %0d has bad parity", col_name(col_cmd_i.op), now));
      failed = 1'b1;
    end
    if (!failed) check_fields();
    if (!(col_cmd_i.op inside {COL_WR, COL_WRA}) && (wdata_i != '0 || wben_i != '0)) begin
      report($sformatf("record: write data or enables set without a write at cycle %0d", now));
    end
    return failed;
  endfunction

  // unused fields must be zero
  function automatic void check_fields();
    logic unused_set;
    case (row_cmd_i.op)
      ROW_ACT: unused_set = 1'b0;
      ROW_PRE, ROW_REFPB: unused_set = row_cmd_i.row != '0;
      ROW_MRS: unused_set = row_cmd_i.bank[MAX_BANK_W-1] || row_cmd_i.row[MAX_ROW_W-1:8] != '0;
      default: unused_set = row_cmd_i.bank != '0 || row_cmd_i.row != '0;
    endcase
    if (unused_set) begin
      report($sformatf("record: %s at cycle %0d has unused fields set", row_name(row_cmd_i.op), now
             ));
    end
    if (col_cmd_i.op == COL_NOP && (col_cmd_i.bank != '0 || col_cmd_i.col != '0)) begin
      report($sformatf("record: column NOP at cycle %0d has unused fields set", now));
    end
  endfunction

  function automatic bit bank_in_range(string command, int unsigned bank);
    if (bank < NUM_BANKS) return 1'b1;
    illegal($sformatf("%s to bank %0d of %0d", command, bank, NUM_BANKS));
    return 1'b0;
  endfunction

  // weak-row service at a REF or REFpb, in busy and message modes
  function automatic void weak_service(int unsigned first, int unsigned last, int unsigned base);
    weak_row_t   rows     [$];
    weak_row_t   row;
    longint      restored;
    longint      need;
    longint      worst;
    longint      lead;
    longint      held;
    bit          message;
    int unsigned appended;
    message = u_base_die.method == RET_MSG;
    if (!message && u_base_die.method != RET_BUSY) return;
    u_base_die.take_due(first, last, age, rows);
    appended = 0;

    // the lead is taken with the frames queued before this refresh, so the rows it adds do not
    // pull in one another
    worst = u_store.weak_limit - u_base_die.lead_age(4, u_timing.timing.trefi, message);
    lead = u_base_die.lead_age(temp_rate, u_timing.timing.trefi, message);
    foreach (rows[i]) begin
      row = rows[i];
      restored = age - u_store.row_age(int'(row.bank), int'(row.row), age);
      need = restored + u_store.weak_limit - lead;
      if (need > age) begin
        u_base_die.schedule(row, restored + worst > age ? restored + worst : need);
      end else if (message) begin
        // a row already announced and not yet restored is not announced again
        if (!(u_base_die.last_frame.exists(row) && u_base_die.last_frame[row] >= restored)) begin
          u_base_die.send(row);
          u_base_die.last_frame[row] = age;
        end
        u_base_die.schedule(row, age + 4 * u_base_die.BUCKET);
      end else if ((appended + 1) * append_cycles + 8 <= busy_limit) begin
        u_store.restore_row(int'(row.bank), int'(row.row), age, "at an appended refresh");
        appended++;
        u_base_die.schedule(row, age + worst);
      end else begin
        // the rest wait for the next refresh, which the lead allows for
        u_base_die.schedule(row, age);
      end
    end
    if (appended != 0) begin
      u_base_die.rows_appended += appended;
      held = longint'(base) + longint'(appended * append_cycles);
      if (held > longint'(busy_next)) busy_next = int'(held);
    end
  endfunction

  function automatic void set_method(logic [7:0] value);
    weak_row_t withdrawn[$];
    u_base_die.set_method(ret_mode_e'(value[1:0]), withdrawn);
    foreach (withdrawn[i]) u_base_die.schedule(withdrawn[i], age);
  endfunction

  // row command execution
  function automatic void exec_row(row_cmd_t cmd);
    int unsigned bank;
    int unsigned first_open;
    string       name;
    bank = int'(cmd.bank);
    name = row_name(cmd.op);
    if (cmd.op == ROW_NOP) return;

    // low-power states accept only their exits
    if (cmd.op == ROW_PDX) begin
      if (power == POWER_DOWN) begin
        u_timing.check_pdx(now);
        power = POWER_ACTIVE;
        u_timing.note_exit(now, 1'b0);
      end
      return;
    end
    if (cmd.op == ROW_SRX) begin
      if (power == POWER_SELF_REFRESH) begin
        u_timing.check_srx(now);
        power = POWER_ACTIVE;
        u_base_die.self_refresh = 1'b0;
        u_timing.note_exit(now, 1'b1);
      end
      return;
    end
    if (power != POWER_ACTIVE) begin
      illegal($sformatf("%s in %s", name, power == POWER_DOWN ? "power-down" : "self-refresh"));
      return;
    end

    case (cmd.op)
      ROW_ACT: begin
        if (!bank_in_range(name, bank)) return;
        if (cmd.row >= (1 << ROW_BITS)) begin
          illegal($sformatf("ACT bank %0d to row %0d of %0d", bank, cmd.row, 1 << ROW_BITS));
          return;
        end
        if (bank_state[bank] == BANK_ACTIVE) begin
          illegal($sformatf("ACT bank %0d row %0d with row %0d open", bank, cmd.row, open_row[bank]
                  ));
          u_store.row_close(bank, age);
        end
        u_timing.check_act(bank, now);
        if (bank_state[bank] == BANK_CLOSING) u_store.row_close(bank, age);
        bank_state[bank] = BANK_ACTIVE;
        open_row[bank]   = int'(cmd.row);
        u_store.row_open(bank, int'(cmd.row), age);
        u_timing.note_act(bank, now);
      end

      ROW_PRE: begin
        if (!bank_in_range(name, bank)) return;
        u_timing.check_common(name, bank, now, 1'b0);
        if (bank_state[bank] != BANK_IDLE) begin
          u_timing.check_pre(name, bank, now);
          close_bank(bank, now);
        end
      end

      ROW_PREA: begin
        u_timing.check_common(name, 0, now, 1'b0);
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (bank_state[b] != BANK_IDLE) begin
            u_timing.check_pre(name, b, now);
            close_bank(b, now);
          end
        end
      end

      ROW_REF: begin
        if (any_bank_open(first_open)) illegal($sformatf("REF with bank %0d open", first_open));
        u_timing.check_ref(now);
        weak_service(0, NUM_BANKS - 1, u_timing.timing.trfc);
        u_timing.note_ref(refresh_end(u_timing.timing.trfc, busy_past_ref),
                          now + longint'(u_timing.timing.trfc) + longint'(busy_limit));
        for (int unsigned b = 0; b < NUM_BANKS; b++) u_store.refresh(b, age);
      end

      ROW_REFPB: begin
        if (!bank_in_range(name, bank)) return;
        if (bank_state[bank] != BANK_IDLE) illegal($sformatf("REFpb with bank %0d open", bank));
        u_timing.check_refpb(bank, now);
        weak_service(bank, bank, u_timing.timing.trfcpb);
        u_timing.note_refpb(bank, now, refresh_end(u_timing.timing.trfcpb, busy_past_refpb),
                            now + longint'(u_timing.timing.trfcpb) + longint'(busy_limit));
        u_store.refresh(bank, age);
      end

      ROW_MRS: begin
        if (any_bank_open(first_open)) illegal($sformatf("MRS with bank %0d open", first_open));
        u_timing.check_mrs(now);
        mode_reg[cmd.bank[3:0]] = cmd.row[7:0];
        if (cmd.bank[3:0] == RET_MR) set_method(cmd.row[7:0]);
        u_timing.note_mrs(now);
      end

      ROW_PDE: begin
        u_timing.check_pde(now);
        power = POWER_DOWN;
        u_timing.note_pde(now);
      end

      ROW_SRE: begin
        if (any_bank_open(first_open)) illegal($sformatf("SRE with bank %0d open", first_open));
        u_timing.check_sre(now);
        power = POWER_SELF_REFRESH;
        u_base_die.self_refresh = 1'b1;
        u_timing.note_sre(now);
      end

      default: illegal(name);
    endcase
  endfunction

  function automatic longint unsigned flip_key(int unsigned bank, int unsigned row,
                                               int unsigned col);
    return (longint'(bank) << 32) | (longint'(row) << 8) | longint'(col);
  endfunction

  function automatic logic [BURST_W-1:0] read_burst(int unsigned bank, int unsigned row,
                                                    int unsigned col);
    logic [BURST_W-1:0] data;
    longint unsigned key;
    data = u_store.read(bank, row, col);
    key  = flip_key(bank, row, col);
    if (transient_flips.exists(key)) begin
      data ^= transient_flips[key];
      transient_flips.delete(key);
      transient_read_at[key] = now;
      transient_applied++;
    end
    return data;
  endfunction

  // column command execution
  function automatic void exec_col(col_cmd_t cmd, logic [BURST_W-1:0] data,
                                   logic [BURST_BYTES-1:0] enables);
    int unsigned bank;
    string       name;
    bit          is_read;
    bank = int'(cmd.bank);
    name = col_name(cmd.op);
    if (cmd.op == COL_NOP) return;
    if (!(cmd.op inside {COL_RD, COL_RDA, COL_WR, COL_WRA})) begin
      illegal($sformatf("%s on the port", name));
      return;
    end
    if (power != POWER_ACTIVE) begin
      illegal($sformatf("%s in %s", name, power == POWER_DOWN ? "power-down" : "self-refresh"));
      return;
    end
    if (!bank_in_range(name, bank)) return;
    is_read = cmd.op inside {COL_RD, COL_RDA};

    // a read of a closed bank still returns a burst to keep the return order
    if (bank_state[bank] != BANK_ACTIVE) begin
      illegal($sformatf(
              "%s to bank %0d, which is %s",
              name,
              bank,
              bank_state[bank] == BANK_IDLE ? "closed" : "precharging"
              ));
      if (is_read) begin
        read_due.push_back(now + longint'(u_timing.timing.rl));
        read_data.push_back(CLOSED_READ);
      end
      return;
    end

    if (is_read) begin
      u_timing.check_rd(name, bank, now);
      read_due.push_back(now + longint'(u_timing.timing.rl));
      read_data.push_back(read_burst(bank, open_row[bank], int'(cmd.col)));
      u_timing.note_rd(bank, now);
    end else begin
      u_timing.check_wr(name, bank, now);
      u_store.write(bank, open_row[bank], int'(cmd.col), data, enables);
      u_timing.note_wr(bank, now);
    end

    if (cmd.op inside {COL_RDA, COL_WRA}) begin
      close_time[bank] = u_timing.earliest_pre(bank);
      bank_state[bank] = BANK_CLOSING;
      u_timing.note_pre(bank, close_time[bank]);
    end
  endfunction

  // outputs for the next cycle
  task automatic drive_outputs();
    rvalid_o <= 1'b0;
    rdata_o  <= '0;
    while (read_due.size() != 0 && read_due[0] <= now) begin
      report($sformatf("read return: burst due at cycle %0d collides with a later one", read_due[0]
             ));
      void'(read_due.pop_front());
      void'(read_data.pop_front());
    end
    if (read_due.size() != 0 && read_due[0] == now + 1) begin
      rvalid_o <= 1'b1;
      rdata_o  <= read_data.pop_front();
      void'(read_due.pop_front());
    end
    par_err_o <= 1'b0;
    if (par_due.size() != 0 && par_due[0] == now + 1) begin
      par_err_o <= 1'b1;
      void'(par_due.pop_front());
    end
    busy_o <= busy_until >= now + 1;
  endtask

  // command kinds an injection can aim at
  function automatic bit kind_matches(string kind, row_cmd_t row, col_cmd_t col,
                                      logic [BURST_BYTES-1:0] enables, output bit on_row);
    bit read;
    bit write;
    read   = col.op inside {COL_RD, COL_RDA};
    write  = col.op inside {COL_WR, COL_WRA};
    on_row = 1'b1;
    case (kind)
      "ANY": begin
        on_row = row.op != ROW_NOP;
        return row.op != ROW_NOP || col.op != COL_NOP;
      end
      "ROW":   return row.op != ROW_NOP;
      "ACT", "PRE", "PREA", "REF", "REFpb", "MRS", "PDE", "PDX", "SRE", "SRX": begin
        return row.op != ROW_NOP && row_name(row.op) == kind;
      end
      default: ;
    endcase
    on_row = 1'b0;
    case (kind)
      "COL": return col.op != COL_NOP;
      "RD": return read;
      "WR": return write;
      "RDA": return col.op == COL_RDA;
      "WRA": return col.op == COL_WRA;
      "WR_PARTIAL": return write && enables != '1;
      default: $fatal(1, "dev pc%0d: no command kind %s", PC, kind);
    endcase
    return 1'b0;
  endfunction

  // flips the parity bit of the record on the way into the device, or only reports
  function automatic bit corrupt(string how, inout row_cmd_t row, inout col_cmd_t col);
    case (how)
      "row": row.par = ~row.par;
      "col": col.par = ~col.par;
      "report": return 1'b1;
      default: $fatal(1, "dev pc%0d: no injection %s", PC, how);
    endcase
    return ^row || ^col;
  endfunction

  function automatic bit inject_now(bit active, inout row_cmd_t row, inout col_cmd_t col);
    bit hit;
    bit on_row;
    hit = 1'b0;
    while (inject_cycles.size() != 0 && inject_cycles[0].when < now)
    void'(inject_cycles.pop_front());
    if (inject_cycles.size() != 0 && inject_cycles[0].when == now) begin
      hit = corrupt(inject_cycles[0].how, row, col);
      void'(inject_cycles.pop_front());
    end

    if (trigger_left != 0 && !trigger_wait_clear && kind_matches(
            trigger_kind, row, col, wben_i, on_row
        )) begin
      trigger_left--;
      if (trigger_left == 0) begin
        hit = corrupt(trigger_how != "" ? trigger_how : on_row ? "row" : "col", row, col) || hit;
      end
    end
    if (trigger_wait_clear && par_clear_i === 1'b1) trigger_wait_clear = 1'b0;

    if (random_ppm != 0 && (active || random_idle) && $urandom_range(999_999) < random_ppm) begin
      hit = corrupt(row.op != ROW_NOP ? "row" : "col", row, col) || hit;
    end
    return hit;
  endfunction

  // one device cycle
  always @(posedge clk_i) begin
    bit failed;
    bit active;
    bit injected;
    row_cmd_t row_rec;
    col_cmd_t col_rec;
    settle_banks();
    failed   = check_records();
    active   = row_cmd_i.op != ROW_NOP || col_cmd_i.op != COL_NOP;
    row_rec  = row_cmd_i;
    col_rec  = col_cmd_i;
    injected = inject_now(active, row_rec, col_rec);
    if (inject_armed && active) begin
      injected = 1'b1;
      inject_armed = 1'b0;
    end
    if (injected) begin
      injected_count++;
      injected_log.push_back('{now, row_cmd_i, col_cmd_i, wdata_i, wben_i});
      failed = 1'b1;
    end
    if (failed) begin
      parity_failures++;
      par_due.push_back(now + longint'(par_lat));
    end

    // the clear takes effect from the next cycle, so a command beside it is lost
    if (par_clear_i === 1'b1) begin
      clear_pulses++;
      if (active && !failed) illegal("command in the parity-clear cycle, which the device ignores");
    end
    if (!ignoring && !failed && par_clear_i !== 1'b1) begin
      exec_row(row_cmd_i);
      exec_col(col_cmd_i, wdata_i, wben_i);
    end else if (active) begin
      ignored_log.push_back('{now, row_cmd_i, col_cmd_i, wdata_i, wben_i});
      if (col_cmd_i.op inside {COL_RD, COL_RDA}) ignored_reads++;
      if (col_cmd_i.op inside {COL_WR, COL_WRA}) ignored_writes++;
    end
    ignoring = failed || (ignoring && par_clear_i !== 1'b1);

    while (u_base_die.lost.size() != 0) begin
      weak_row_t row;
      row = u_base_die.lost.pop_front();
      u_store.excuse(int'(row.bank), int'(row.row));
    end

    drive_outputs();
    if (power != POWER_SELF_REFRESH) age += temp_rate;
    now++;
  end

  // testbench controls
  task automatic set_timing(input cfg_timing_t timing);
    if (timing.rl == 0) $fatal(1, "dev pc%0d: RL of zero cannot be modelled", PC);
    u_timing.timing = timing;
    u_store.refresh_interval = timing.trefi;
  endtask

  task automatic set_retention_scale(input int unsigned factor);
    u_store.configure(factor, age);
  endtask

  task automatic set_postpone_max(input int unsigned count);
    u_store.postpone_max = count;
  endtask

  // 1, 2 or 4: rows age that many times faster
  task automatic set_temp_rate(input int unsigned rate);
    if (!(rate inside {1, 2, 4})) $fatal(1, "dev pc%0d: temperature rate %0d", PC, rate);
    temp_rate = rate;
  endtask

  task automatic set_par_lat(input int unsigned cycles);
    if (cycles < 1 || cycles > PAR_LAT_MAX) $fatal(1, "dev pc%0d: PAR_LAT %0d", PC, cycles);
    par_lat = cycles;
  endtask

  task automatic set_busy_limit(input int unsigned cycles);
    busy_limit = cycles;
  endtask

  task automatic extend_busy(input int unsigned cycles);
    busy_next = cycles;
  endtask

  task automatic hold_busy_past(input int unsigned ref_cycles, input int unsigned refpb_cycles);
    busy_past_ref   = ref_cycles;
    busy_past_refpb = refpb_cycles;
  endtask

  task automatic inject_parity_error();
    inject_armed = 1'b1;
  endtask

  // how: "row" or "col" flips that record's parity, "report" fails the cycle as it is
  task automatic inject_at(input longint when, input string how = "row");
    int unsigned index;
    index = 0;
    while (index < inject_cycles.size() && inject_cycles[index].when <= when) index++;
    inject_cycles.insert(index, '{when, how});
  endtask

  // the count-th command of a kind from now, or from the cycle after the next clear pulse
  task automatic inject_on(input string kind, input int unsigned count = 1,
                           input bit after_clear = 1'b0, input string how = "");
    bit on_row;
    void'(kind_matches(kind, '0, '0, '0, on_row));
    trigger_kind = kind;
    trigger_left = count;
    trigger_how = how;
    trigger_wait_clear = after_clear;
  endtask

  task automatic inject_random(input int unsigned per_million, input bit idle_cycles = 1'b0);
    random_ppm  = per_million;
    random_idle = idle_cycles;
  endtask

  task automatic inject_cancel();
    inject_cycles.delete();
    trigger_left = 0;
    random_ppm   = 0;
    inject_armed = 1'b0;
  endtask

  function automatic bit inject_pending();
    return trigger_left != 0 || inject_cycles.size() != 0 || inject_armed;
  endfunction

  function automatic longint cycle_now();
    return now;
  endfunction

  task automatic expect_violations(input bit enable);
    expect_errors = enable;
    u_timing.expect_errors = enable;
    u_store.expect_errors = enable;
  endtask

  task automatic set_unwritten_zero(input bit enable);
    u_store.unwritten_zero = enable;
  endtask

  task automatic set_weak_row(input int unsigned bank, input int unsigned row);
    add_weak_row(bank, row, 0);
  endtask

  // a weak row whose last restore lies phase cycles of 1X age in the past
  task automatic add_weak_row(input int unsigned bank, input int unsigned row, input longint phase);
    weak_row_t entry;
    if (!u_store.is_weak(bank, row)) weak_population++;
    u_store.set_weak_phase(bank, row, phase, age);
    entry.bank = MAX_BANK_W'(bank);
    entry.row  = MAX_ROW_W'(row);
    u_base_die.schedule(entry, age - phase + u_store.weak_limit - u_base_die.lead_age(
                        4, u_timing.timing.trefi, 1'b1));
  endtask

  // a random population of permille / 1000 of the rows, divided by the retention scale; each row
  // has been refreshed by the sweep and since then every period of its retention less the base
  // die's lead, from an offset of its own
  task automatic add_weak_population(input int unsigned permille, input int unsigned scale,
                                     ref weak_row_t rows[$]);
    longint      period;
    longint      target;
    longint      since;
    longint      offset;
    int unsigned bank;
    int unsigned row;
    weak_row_t   entry;
    target = longint'(NUM_BANKS) * longint'(1 << ROW_BITS) * longint'(permille) / 1000 /
        longint'(scale);
    period = u_store.weak_limit - u_base_die.lead_age(temp_rate, u_timing.timing.trefi, 1'b1);
    if (period < 1) period = 1;
    u_store.settle_sweep(age);
    for (longint added = 0; added < target;) begin
      bank = $urandom_range(NUM_BANKS - 1);
      row  = $urandom_range((1 << ROW_BITS) - 1);
      if (u_store.is_weak(bank, row)) continue;
      since  = u_store.row_age(bank, row, age);
      offset = longint'($urandom()) % period;
      add_weak_row(bank, row, since < offset ? since : (since - offset) % period);
      entry.bank = MAX_BANK_W'(bank);
      entry.row  = MAX_ROW_W'(row);
      rows.push_back(entry);
      added++;
    end
  endtask

  // counter positions not refreshed since the start, dated as a running sweep would have left them
  task automatic settle_sweep();
    u_store.settle_sweep(age);
  endtask

  // age at which the base die announces a weak row in message mode, with the frames queued now
  function automatic longint announce_age();
    return u_store.weak_limit - u_base_die.lead_age(temp_rate, u_timing.timing.trefi, 1'b1);
  endfunction

  // a row opened since the sweep last refreshed it
  function automatic bit opened_since_sweep(input int unsigned bank, input int unsigned row);
    return u_store.row_age(bank, row, age) < age - u_store.visit[u_store.group_index(bank, row)];
  endfunction

  // a random row of the bank's counter position that the sweep refreshed about since cycles of age
  // ago, at one position per interval
  function automatic int unsigned swept_row(input int unsigned bank, input longint since);
    longint      back;
    int unsigned position;
    u_store.ensure_configured();
    back = (since + longint'(u_store.refresh_interval / 2)) / longint'(u_store.refresh_interval);
    if (back < 1) back = 1;
    if (back > longint'(u_store.positions)) back = longint'(u_store.positions);
    position = (u_store.refresh_pointer[bank] + u_store.positions - int'(back)) % u_store.positions;
    return (position << u_store.group_shift) + $urandom_range(u_store.rows_per_group - 1);
  endfunction

  // the rows turn normal, as on a stack without weak rows
  task automatic clear_weak_rows();
    u_store.clear_weak();
    u_base_die.forget_rows();
    weak_population = 0;
  endtask

  // base-die settings and injectors
  task automatic set_base_die_window(input int unsigned cycles);
    u_base_die.window = cycles;
  endtask

  task automatic set_base_die_guard(input int unsigned rate);
    u_base_die.guard_rate = rate;
  endtask

  task automatic set_frame_idle(input int unsigned cycles);
    u_base_die.idle_max = cycles;
  endtask

  task automatic inject_crc_error(input int unsigned frames);
    u_base_die.crc_armed += frames;
  endtask

  task automatic inject_dropped_frame(input int unsigned frames);
    u_base_die.drop_armed += frames;
  endtask

  task automatic inject_strobe_gap(input int unsigned cycles);
    u_base_die.gap_armed = cycles;
  endtask

  // a frame for a named row: through the method's queue, or forced at any time
  task automatic send_frame(input int unsigned bank, input int unsigned row, input bit forced,
                            input bit bad_type = 1'b0);
    weak_row_t entry;
    entry.bank = MAX_BANK_W'(bank);
    entry.row  = MAX_ROW_W'(row);
    if (forced) u_base_die.send_forced(entry, bad_type);
    else u_base_die.send(entry);
  endtask

  function automatic int unsigned frames_sent();
    return u_base_die.frames_sent;
  endfunction

  function automatic int unsigned frames_queued();
    return u_base_die.queued();
  endfunction

  function automatic int unsigned rows_appended();
    return u_base_die.rows_appended;
  endfunction

  function automatic ret_mode_e base_die_method();
    return u_base_die.method;
  endfunction

  function automatic longint weak_row_age(input int unsigned bank, input int unsigned row);
    return u_store.row_age(bank, row, age);
  endfunction

  function automatic longint weak_retention();
    return u_store.weak_limit;
  endfunction

  function automatic longint device_age();
    return age;
  endfunction

  // open banks are precharged first, as the device requires
  task automatic enter_self_refresh();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_state[b] != BANK_IDLE) close_bank(b, now);
    end
    power = POWER_SELF_REFRESH;
    u_base_die.self_refresh = 1'b1;
    u_timing.note_sre(now);
  endtask

  task automatic enter_power_down();
    power = POWER_DOWN;
    u_timing.note_pde(now);
  endtask

  task automatic poke_burst(input int unsigned bank, input int unsigned row, input int unsigned col,
                            input logic [BURST_W-1:0] data);
    u_store.poke(bank, row, col, data, age);
  endtask

  // without the check bytes that poke_burst keeps in step
  task automatic poke_burst_raw(input int unsigned bank, input int unsigned row,
                                input int unsigned col, input logic [BURST_W-1:0] data);
    u_store.poke_raw(bank, row, col, data, age);
  endtask

  // bit flips on the read path: transient ones reach the next read of the burst only, sticky
  // ones change the stored data until it is written again
  task automatic flip_transient(input int unsigned bank, input int unsigned row,
                                input int unsigned col, input logic [BURST_W-1:0] mask);
    longint unsigned key;
    key = flip_key(bank, row, col);
    if (transient_flips.exists(key)) transient_flips[key] ^= mask;
    else transient_flips[key] = mask;
  endtask

  task automatic flip_sticky(input int unsigned bank, input int unsigned row,
                             input int unsigned col, input logic [BURST_W-1:0] mask);
    u_store.flip(bank, row, col, mask);
    sticky_applied++;
  endtask

  task automatic flip_cancel();
    transient_flips.delete();
  endtask

  function automatic int unsigned transient_flips_applied();
    return transient_applied;
  endfunction

  function automatic int unsigned transient_flips_pending();
    return transient_flips.num();
  endfunction

  function automatic bit transient_flip_pending(input int unsigned bank, input int unsigned row,
                                                input int unsigned col);
    return transient_flips.exists(flip_key(bank, row, col));
  endfunction

  // no flip pending on the burst, and none read in the last cycles given
  function automatic bit transient_flip_settled(input int unsigned bank, input int unsigned row,
                                                input int unsigned col, input longint cycles);
    longint unsigned key;
    key = flip_key(bank, row, col);
    if (transient_flips.exists(key)) return 1'b0;
    return !transient_read_at.exists(key) || now - transient_read_at[key] >= cycles;
  endfunction

  function automatic logic [BURST_W-1:0] peek_burst(input int unsigned bank, input int unsigned row,
                                                    input int unsigned col);
    return u_store.read(bank, row, col);
  endfunction

  task automatic final_check();
    u_store.final_check(age);
  endtask

  function automatic int unsigned violations();
    return violation_count + u_timing.violation_count + u_store.violation_count;
  endfunction

  function automatic int unsigned retention_violations();
    return u_store.violation_count;
  endfunction

  function automatic int unsigned parity_reports();
    return parity_failures;
  endfunction

  function automatic int unsigned injected_parity_errors();
    return injected_count;
  endfunction

  function automatic longint last_injected_cycle();
    return injected_log.size() != 0 ? injected_log[$].cycle : -1;
  endfunction

  function automatic row_cmd_t last_injected_row();
    return injected_log.size() != 0 ? injected_log[$].row : '0;
  endfunction

  function automatic col_cmd_t last_injected_col();
    return injected_log.size() != 0 ? injected_log[$].col : '0;
  endfunction

  // a write that an earlier error made the device ignore, with the same data
  function automatic bit was_ignored_write(input col_cmd_t col, input logic [BURST_W-1:0] data,
                                           input logic [BURST_BYTES-1:0] enables,
                                           input longint issued_by);
    foreach (ignored_log[i]) begin
      if (ignored_log[i].cycle < issued_by && ignored_log[i].col.op == col.op &&
          ignored_log[i].col.bank == col.bank && ignored_log[i].col.col == col.col &&
          ignored_log[i].data == data && ignored_log[i].enables == enables) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [BURST_W-1:0] last_injected_data();
    return injected_log.size() != 0 ? injected_log[$].data : '0;
  endfunction

  function automatic logic [BURST_BYTES-1:0] last_injected_enables();
    return injected_log.size() != 0 ? injected_log[$].enables : '0;
  endfunction

  // row open in a bank, or -1
  function automatic int open_row_of(input int unsigned bank);
    return bank_state[bank] == BANK_ACTIVE ? int'(open_row[bank]) : -1;
  endfunction

  // ignored writes after a cycle that no injection failed, so only the error made them lost
  function automatic int unsigned ignored_writes_after(input longint first);
    int unsigned count;
    bit injected;
    count = 0;
    foreach (ignored_log[i]) begin
      if (ignored_log[i].cycle <= first || !(ignored_log[i].col.op inside {COL_WR, COL_WRA})) begin
        continue;
      end
      injected = 1'b0;
      foreach (injected_log[j]) if (injected_log[j].cycle == ignored_log[i].cycle) injected = 1'b1;
      if (!injected) count++;
    end
    return count;
  endfunction

  function automatic int unsigned ignored_write_count();
    return ignored_writes;
  endfunction

  function automatic int unsigned ignored_read_count();
    return ignored_reads;
  endfunction

  function automatic int unsigned parity_clears();
    return clear_pulses;
  endfunction

  function automatic int unsigned reports_due();
    return par_due.size();
  endfunction

  // bursts still on their way back or on the data pins
  function automatic bit reads_in_flight();
    return read_due.size() != 0;
  endfunction

  function automatic bit write_in_flight();
    return now - u_timing.last_wr_any <= longint'(u_timing.timing.wl) + 1;
  endfunction

  function automatic int unsigned busy_overruns();
    return busy_timeouts;
  endfunction

  function automatic logic [7:0] mode_register(input int unsigned index);
    return mode_reg[index%MODE_REGS];
  endfunction

  function automatic bit ignoring_commands();
    return ignoring;
  endfunction

  function automatic bit in_power_down();
    return power == POWER_DOWN;
  endfunction

  function automatic bit in_self_refresh();
    return power == POWER_SELF_REFRESH;
  endfunction

  // port invariants
  `BHM_ASSERT_KNOWN(ParClearKnown, par_clear_i, clk_i, 1'b1)
  `BHM_ASSERT(WriteEnablesKnown, col_cmd_i.op inside {COL_WR, COL_WRA} |-> !$isunknown(wben_i),
              clk_i, 1'b1)
  `BHM_ASSERT(ReadDataOnlyValid, !rvalid_o |-> rdata_o == '0, clk_i, 1'b1)

endmodule
