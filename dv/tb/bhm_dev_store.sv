`include "bhm_assert.svh"

module bhm_dev_store
  import bhm_pkg::*;
  import bhm_ecc_ref_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14,
    parameter int unsigned PC        = 0
);

  localparam int unsigned RETENTION_CYCLES = 12_800_000;
  localparam int unsigned SWEEP_REFRESHES = 8192;
  localparam int unsigned COLUMNS = 1 << COL_W;
  localparam int unsigned POSTPONE_DEFAULT = 8;

  `BHM_ASSERT_INIT(RowBitsFit, ROW_BITS >= 13 && ROW_BITS <= MAX_ROW_W)

  typedef logic [MAX_BANK_W+MAX_ROW_W-1:0] row_key_t;
  typedef logic [MAX_BANK_W+MAX_ROW_W+COL_W:0] burst_key_t;

  // bursts and per-row bookkeeping
  logic [BURST_W-1:0] bursts[burst_key_t];
  int unsigned row_bursts[row_key_t];
  longint row_closed[row_key_t];
  bit weak_rows[row_key_t];

  // weak-row phase: until its first restore a weak row counts its age from weak_origin
  longint weak_origin[row_key_t];
  longint weak_since[row_key_t];
  int unsigned weak_in_group[int unsigned][$];

  // rows whose loss the base die has announced, reported without counting
  bit excused[row_key_t];

  // refresh counter positions, bank-major, sized on first use
  longint visit[];
  bit visited[];
  int unsigned group_weak[];
  int unsigned refresh_pointer[NUM_BANKS] = '{default: 0};
  int unsigned positions = 0;
  int unsigned rows_per_group = 0;
  int unsigned group_shift = 0;

  // open rows do not age
  bit row_is_open[NUM_BANKS] = '{default: 1'b0};
  int unsigned open_row[NUM_BANKS] = '{default: 0};

  longint nominal_limit = RETENTION_CYCLES;
  longint weak_limit = RETENTION_CYCLES / 4;
  int unsigned postpone_max = POSTPONE_DEFAULT;
  int unsigned refresh_interval = TIMING_DEFAULT.trefi;
  bit unwritten_zero = 1'b0;
  bit expect_errors = 1'b0;
  int unsigned violation_count = 0;

  function automatic longint allowance();
    return longint'(postpone_max) * longint'(refresh_interval);
  endfunction

  function automatic void ensure_configured();
    if (positions == 0) configure(1, 0);
  endfunction

  function automatic row_key_t row_key(int unsigned bank, int unsigned row);
    return {MAX_BANK_W'(bank), MAX_ROW_W'(row)};
  endfunction

  function automatic burst_key_t burst_key(int unsigned bank, int unsigned row, int unsigned col);
    return {1'(PC), MAX_BANK_W'(bank), MAX_ROW_W'(row), COL_W'(col)};
  endfunction

  function automatic int unsigned group_index(int unsigned bank, int unsigned row);
    ensure_configured();
    return bank * positions + (row >> group_shift);
  endfunction

  function automatic void report(string message);
    violation_count++;
    if (expect_errors) $display("dev pc%0d: expected violation: %s", PC, message);
    else $error("dev pc%0d: %s", PC, message);
  endfunction

  // scale must be a power of two so that a sweep covers whole rows
  function automatic void configure(int unsigned factor, longint age);
    int unsigned total_groups;
    int unsigned index;
    if (factor == 0 || (factor & (factor - 1)) != 0 || factor > SWEEP_REFRESHES) begin
      $fatal(1, "dev pc%0d: retention scale %0d is not a power of two up to %0d", PC, factor,
             SWEEP_REFRESHES);
    end
    positions = SWEEP_REFRESHES / factor;
    rows_per_group = (1 << ROW_BITS) / positions;
    group_shift = $clog2(rows_per_group);
    nominal_limit = RETENTION_CYCLES / factor;
    weak_limit = nominal_limit / 4;
    total_groups = NUM_BANKS * positions;
    visit = new[total_groups];
    visited = new[total_groups];
    group_weak = new[total_groups];
    foreach (visit[i]) begin
      visit[i] = age;
      group_weak[i] = 0;
    end
    weak_in_group.delete();
    foreach (weak_rows[key]) begin
      index = group_index(int'(key[MAX_ROW_W+:MAX_BANK_W]), int'(key[MAX_ROW_W-1:0]));
      group_weak[index]++;
      weak_in_group[index].push_back(int'(key[MAX_ROW_W-1:0]));
    end
    for (int b = 0; b < NUM_BANKS; b++) refresh_pointer[b] = 0;
  endfunction

  // unwritten bursts read as one 32-bit word per address:
  // {1, pc, bank[4:0], row[15:0], col[5:0], word[2:0]}
  function automatic logic [BURST_W-1:0] data_fill(int unsigned bank, int unsigned row,
                                                   int unsigned col);
    logic [BURST_W-1:0] pattern;
    for (int unsigned word = 0; word < BURST_W / 32; word++) begin
      pattern[word*32+:32] = {
        1'b1, 1'(PC), MAX_BANK_W'(bank), MAX_ROW_W'(row), COL_W'(col), 3'(word)
      };
    end
    return pattern;
  endfunction

  // an unwritten check burst holds the check bytes of its four unwritten lines, so those decode
  // clean; all zeros is a code word, so the zero fill needs nothing more
  function automatic logic [BURST_W-1:0] fill_pattern(int unsigned bank, int unsigned row,
                                                      int unsigned col);
    logic [BURST_W-1:0] pattern;
    int unsigned slot;
    if (unwritten_zero) return '0;
    if (!is_check_column(col)) return data_fill(bank, row, col);
    for (int unsigned quarter = 0; quarter < 4; quarter++) begin
      slot = 4 * (col - HSIAO_CHECK_COL_FIRST) + quarter;
      pattern[quarter*64+:64] =
          line_check_bytes({data_fill(bank, row, 2 * slot + 1), data_fill(bank, row, 2 * slot)});
    end
    return pattern;
  endfunction

  function automatic logic [BURST_W-1:0] read(int unsigned bank, int unsigned row,
                                              int unsigned col);
    burst_key_t key;
    key = burst_key(bank, row, col);
    if (bursts.exists(key)) return bursts[key];
    return fill_pattern(bank, row, col);
  endfunction

  function automatic void add_burst(int unsigned bank, int unsigned row);
    row_key_t key;
    key = row_key(bank, row);
    if (row_bursts.exists(key)) row_bursts[key]++;
    else row_bursts[key] = 1;
  endfunction

  function automatic void write(int unsigned bank, int unsigned row, int unsigned col,
                                logic [BURST_W-1:0] data, logic [BURST_BYTES-1:0] enables);
    burst_key_t               key;
    logic       [BURST_W-1:0] merged;
    key = burst_key(bank, row, col);
    if (enables == '0) return;
    merged = read(bank, row, col);
    for (int unsigned i = 0; i < BURST_BYTES; i++) begin
      if (enables[i]) merged[i*8+:8] = data[i*8+:8];
    end
    if (!bursts.exists(key)) add_burst(bank, row);
    bursts[key] = merged;
  endfunction

  // a poked row counts as freshly restored
  function automatic void poke_raw(int unsigned bank, int unsigned row, int unsigned col,
                                   logic [BURST_W-1:0] data, longint age);
    burst_key_t key;
    key = burst_key(bank, row, col);
    if (!bursts.exists(key)) add_burst(bank, row);
    bursts[key] = data;
    if (!(row_is_open[bank] && open_row[bank] == row)) row_closed[row_key(bank, row)] = age;
  endfunction

  // a poked data burst takes its check bytes along, as a controller write would
  function automatic void poke(int unsigned bank, int unsigned row, int unsigned col,
                               logic [BURST_W-1:0] data, longint age);
    logic [BURST_W-1:0] checks;
    int unsigned slot;
    poke_raw(bank, row, col, data, age);
    if (col >= HSIAO_CHECK_COL_FIRST) return;
    slot   = col / 2;
    checks = read(bank, row, check_column_of(slot));
    for (int unsigned w = 0; w < 4; w++) begin
      checks[check_byte_of(slot, 4*(col%2)+w)*8+:8] = hsiao_encode(data[w*64+:64]);
    end
    poke_raw(bank, row, check_column_of(slot), checks, age);
  endfunction

  // stored bits flipped in place, as a cell upset
  function automatic void flip(int unsigned bank, int unsigned row, int unsigned col,
                               logic [BURST_W-1:0] mask);
    burst_key_t key;
    logic [BURST_W-1:0] data;
    key  = burst_key(bank, row, col);
    data = read(bank, row, col) ^ mask;
    if (!bursts.exists(key)) add_burst(bank, row);
    bursts[key] = data;
  endfunction

  function automatic void set_weak(int unsigned bank, int unsigned row);
    set_weak_phase(bank, row, 0, 0);
  endfunction

  // the row enters with an age of phase, as if last restored that long ago
  function automatic void set_weak_phase(int unsigned bank, int unsigned row, longint phase,
                                         longint age);
    row_key_t    key;
    int unsigned index;
    key = row_key(bank, row);
    if (!weak_rows.exists(key)) begin
      index = group_index(bank, row);
      weak_rows[key] = 1'b1;
      group_weak[index]++;
      weak_in_group[index].push_back(row);
    end
    weak_origin[key] = age - phase;
    weak_since[key]  = age;
  endfunction

  // positions not refreshed since configure are dated as a running sweep would have left them,
  // one refresh interval apart behind each bank's counter
  function automatic void settle_sweep(longint age);
    int unsigned ahead;
    ensure_configured();
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned position = 0; position < positions; position++) begin
        if (visited[bank*positions+position]) continue;
        ahead = (position + positions - refresh_pointer[bank]) % positions;
        visit[bank*positions+position] = age - longint'(positions - ahead) *
            longint'(refresh_interval);
        visited[bank*positions+position] = 1'b1;
      end
    end
  endfunction

  function automatic void clear_weak();
    weak_rows.delete();
    weak_origin.delete();
    weak_since.delete();
    weak_in_group.delete();
    excused.delete();
    foreach (group_weak[i]) group_weak[i] = 0;
  endfunction

  function automatic bit is_weak(int unsigned bank, int unsigned row);
    return weak_rows.exists(row_key(bank, row));
  endfunction

  function automatic void excuse(int unsigned bank, int unsigned row);
    excused[row_key(bank, row)] = 1'b1;
  endfunction

  // a refresh of one row by the device itself, as the base die appends it
  function automatic void restore_row(int unsigned bank, int unsigned row, longint age,
                                      string where);
    void'(check_row(bank, row, age, where, 1'b1));
    if (!(row_is_open[bank] && open_row[bank] == row)) row_closed[row_key(bank, row)] = age;
    excused.delete(row_key(bank, row));
  endfunction

  // retention
  function automatic longint row_age(int unsigned bank, int unsigned row, longint age);
    row_key_t key;
    longint   restored;
    key = row_key(bank, row);
    restored = visit[group_index(bank, row)];
    if (row_closed.exists(key) && row_closed[key] > restored) restored = row_closed[key];
    if (weak_since.exists(key) && restored <= weak_since[key]) restored = weak_origin[key];
    if (row_is_open[bank] && open_row[bank] == row) restored = age;
    return age - restored;
  endfunction

  function automatic longint row_limit(int unsigned bank, int unsigned row);
    return (weak_rows.exists(row_key(bank, row)) ? weak_limit : nominal_limit) + allowance();
  endfunction

  // two flips in every 64-bit word, so the damage is never correctable
  function automatic void decay(int unsigned bank, int unsigned row);
    burst_key_t               key;
    logic       [BURST_W-1:0] data;
    for (int unsigned col = 0; col < COLUMNS; col++) begin
      key = burst_key(bank, row, col);
      if (!bursts.exists(key)) continue;
      data = bursts[key];
      for (int unsigned word = 0; word < BURST_W / 64; word++) begin
        data[word*64+(col+word)%64] = ~data[word*64+(col+word)%64];
        data[word*64+(col+word+29)%64] = ~data[word*64+(col+word+29)%64];
      end
      bursts[key] = data;
    end
  endfunction

  // returns 1 when the row had outlived its retention
  function automatic bit check_row(int unsigned bank, int unsigned row, longint age, string where,
                                   bit quiet_if_empty);
    longint aged;
    longint limit;
    bit     has_data;
    aged  = row_age(bank, row, age);
    limit = row_limit(bank, row);
    if (aged <= limit) return 1'b0;
    has_data = row_bursts.exists(row_key(bank, row));

    // the data of an excused row is left intact, so the scoreboard keeps checking the others
    if (excused.exists(row_key(bank, row))) begin
      $display("dev pc%0d: retention: bank %0d row %0d %s after %0d cycles of age, lost frame", PC,
               bank, row, where, aged);
      return 1'b1;
    end
    if (has_data) decay(bank, row);
    if (has_data || !quiet_if_empty || weak_rows.exists(row_key(bank, row))) begin
      report($sformatf(
             "retention: bank %0d row %0d %s after %0d cycles of age (limit %0d)%s",
             bank,
             row,
             where,
             aged,
             limit,
             has_data ? ", data corrupted" : ""
             ));
    end
    return 1'b1;
  endfunction

  // rows without data are summed into one report per counter position
  function automatic void scan_group(int unsigned bank, int unsigned position, longint age,
                                     string where);
    int unsigned first;
    int unsigned lost;
    first = position << group_shift;
    lost  = 0;
    for (int unsigned row = first; row < first + rows_per_group; row++) begin
      if (row_is_open[bank] && open_row[bank] == row) continue;
      if (check_row(bank, row, age, where, 1'b1)) begin
        if (!row_bursts.exists(row_key(bank, row)) && !weak_rows.exists(row_key(bank, row))) lost++;
      end
    end
    if (lost != 0) begin
      report($sformatf(
             "retention: %0d empty rows of bank %0d from row %0d %s unrefreshed",
             lost,
             bank,
             first,
             where
             ));
    end
  endfunction

  function automatic void refresh(int unsigned bank, longint age);
    int unsigned position;
    int unsigned index;
    longint      gap;
    ensure_configured();
    position = refresh_pointer[bank];
    index = bank * positions + position;
    gap = age - visit[index];
    if (gap > nominal_limit + allowance() ||
        (group_weak[index] != 0 && gap > weak_limit + allowance())) begin
      scan_group(bank, position, age, "at refresh");
    end else if (weak_in_group.exists(index)) begin
      for (int i = 0; i < weak_in_group[index].size(); i++) begin
        void'(check_row(bank, weak_in_group[index][i], age, "at refresh", 1'b1));
      end
    end
    if (weak_in_group.exists(index)) begin
      for (int i = 0; i < weak_in_group[index].size(); i++)
      excused.delete(row_key(bank, weak_in_group[index][i]));
    end
    visit[index] = age;
    visited[index] = 1'b1;
    refresh_pointer[bank] = (position + 1) % positions;
  endfunction

  function automatic void row_open(int unsigned bank, int unsigned row, longint age);
    void'(check_row(bank, row, age, "at ACT", 1'b0));
    row_is_open[bank] = 1'b1;
    open_row[bank] = row;
  endfunction

  function automatic void row_close(int unsigned bank, longint age);
    if (!row_is_open[bank]) return;
    row_closed[row_key(bank, open_row[bank])] = age;
    excused.delete(row_key(bank, open_row[bank]));
    row_is_open[bank] = 1'b0;
  endfunction

  // a row can only have outlived its retention where its counter position did
  function automatic void final_check(longint age);
    longint gap;
    ensure_configured();
    for (int unsigned index = 0; index < NUM_BANKS * positions; index++) begin
      gap = age - visit[index];
      if (gap > nominal_limit + allowance() ||
          (group_weak[index] != 0 && gap > weak_limit + allowance())) begin
        scan_group(index / positions, index % positions, age, "at the end");
      end else if (weak_in_group.exists(index)) begin
        for (int i = 0; i < weak_in_group[index].size(); i++) begin
          void'(check_row(index / positions, weak_in_group[index][i], age, "at the end", 1'b1));
        end
      end
    end
  endfunction

endmodule
