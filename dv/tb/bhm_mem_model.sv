module bhm_mem_model
  import bhm_pkg::*;
  import bhm_tb_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);

  // one write of one line, in AW order
  typedef struct {
    longint unsigned       seq;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_W-1:0]     data;
    longint                t_data;
    longint                t_resp;
  } version_t;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  logic            [    LINE_W-1:0] base_data    [longint unsigned];
  logic            [LINE_BYTES-1:0] base_mask    [longint unsigned];
  version_t                         history      [longint unsigned] [$];
  longint unsigned                  next_seq = 1;

  // per 64-bit word: uncorrectable (poisoned or flipped twice), or unknown after a reset
  logic            [           7:0] base_ue      [longint unsigned];
  logic            [           7:0] base_unknown [longint unsigned];

  // address map
  function automatic logic map_bit(logic [LINE_ADDR_W-1:0] la, logic [MAP_SEL_W-1:0] sel);
    return (sel < LINE_ADDR_W) ? la[sel] : 1'b0;
  endfunction

  function automatic line_kind_e decode(cfg_map_t map, logic [LINE_ADDR_W-1:0] la,
                                        output longint unsigned key);
    logic                   pc;
    logic [ MAX_BANK_W-1:0] bank;
    logic [  MAX_ROW_W-1:0] row;
    logic [     SLOT_W-1:0] slot;
    logic [LINE_ADDR_W-1:0] used;
    pc   = map_bit(la, map.pc_sel);
    bank = '0;
    row  = '0;
    slot = '0;
    used = '0;
    if (map.pc_sel < LINE_ADDR_W) used[map.pc_sel] = 1'b1;
    for (int unsigned i = 0; i < BANK_W; i++) begin
      bank[i] = map_bit(la, map.bank_sel[i]);
      if (map.bank_sel[i] < LINE_ADDR_W) used[map.bank_sel[i]] = 1'b1;
    end
    for (int unsigned j = 0; j < ROW_BITS; j++) begin
      row[j] = map_bit(la, map.row_sel[j]);
      if (map.row_sel[j] < LINE_ADDR_W) used[map.row_sel[j]] = 1'b1;
    end
    for (int unsigned k = 0; k < SLOT_W; k++) begin
      slot[k] = map_bit(la, map.slot_sel[k]);
      if (map.slot_sel[k] < LINE_ADDR_W) used[map.slot_sel[k]] = 1'b1;
    end
    for (int unsigned i = 0; i < BANK_W; i++) begin
      bank[i] = bank[i] ^ (^(row & map.bank_xor[i]));
    end
    key = {pc, bank, row, slot};
    if ((la & ~used) != '0) return LINE_RANGE;
    if (slot >= DATA_SLOTS) return LINE_HOLE;
    return LINE_OK;
  endfunction

  // line address that the reset map sends to a location
  function automatic logic [LINE_ADDR_W-1:0] default_line(int unsigned pc, int unsigned bank,
                                                          int unsigned row, int unsigned slot);
    logic [LINE_ADDR_W-1:0] la;
    la = '0;
    la[0] = pc[0];
    la[2:1] = slot[1:0];
    for (int unsigned i = 0; i < BANK_W; i++) la[3+i] = bank[i];
    for (int unsigned j = 0; j < ROW_BITS; j++) la[3+BANK_W+j] = row[j];
    for (int unsigned k = 0; k < 3; k++) la[3+BANK_W+ROW_BITS+k] = slot[2+k];
    return la;
  endfunction

  // writes
  function automatic longint unsigned add_write(longint unsigned key, logic [LINE_BYTES-1:0] mask,
                                                logic [LINE_W-1:0] data, longint t_data);
    version_t version;
    version.seq = next_seq;
    version.mask = mask;
    version.data = data;
    version.t_data = t_data;
    version.t_resp = NEVER;
    next_seq++;
    history[key].push_back(version);
    return version.seq;
  endfunction

  function automatic void set_response(longint unsigned key, longint unsigned seq, longint t_resp);
    if (!history.exists(key)) return;
    for (int i = 0; i < history[key].size(); i++) begin
      if (history[key][i].seq == seq) history[key][i].t_resp = t_resp;
    end
  endfunction

  // a word is written with a fresh check byte only when all its strobes are set; any other word
  // keeps its decode, because a read-modify-write poisons old data that stays uncorrectable
  function automatic logic [7:0] full_words(logic [LINE_BYTES-1:0] mask);
    logic [7:0] full;
    for (int w = 0; w < 8; w++) full[w] = &mask[w*8+:8];
    return full;
  endfunction

  function automatic logic [7:0] ue_of(longint unsigned key);
    return base_ue.exists(key) ? base_ue[key] : '0;
  endfunction

  function automatic logic [7:0] unknown_of(longint unsigned key);
    return base_unknown.exists(key) ? base_unknown[key] : '0;
  endfunction

  // merge answered writes that no outstanding or later read can miss
  function automatic void fold(longint unsigned key, longint oldest_ar);
    logic [7:0] full;
    if (!history.exists(key)) return;
    if (!base_mask.exists(key)) begin
      base_mask[key] = '0;
      base_data[key] = '0;
    end
    while (history[key].size() > 0 && history[key][0].t_resp < oldest_ar) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (history[key][0].mask[b]) base_data[key][b*8+:8] = history[key][0].data[b*8+:8];
      end
      base_mask[key] |= history[key][0].mask;
      full = full_words(history[key][0].mask);
      if (base_ue.exists(key)) base_ue[key] &= ~full;
      if (base_unknown.exists(key)) base_unknown[key] &= ~full;
      void'(history[key].pop_front());
    end
    if (history[key].size() == 0) history.delete(key);
  endfunction

  // line contents after the first count writes still in the history
  function automatic void state_after(
      longint unsigned key, int count, output logic [LINE_W-1:0] data,
      output logic [LINE_BYTES-1:0] mask, output logic [7:0] ue, output logic [7:0] unknown);
    logic [7:0] full;
    data = base_data.exists(key) ? base_data[key] : '0;
    mask = base_mask.exists(key) ? base_mask[key] : '0;
    ue = ue_of(key);
    unknown = unknown_of(key);
    if (!history.exists(key)) return;
    for (int v = 0; v < count && v < history[key].size(); v++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (history[key][v].mask[b]) data[b*8+:8] = history[key][v].data[b*8+:8];
      end
      mask |= history[key][v].mask;
      full = full_words(history[key][v].mask);
      ue &= ~full;
      unknown &= ~full;
    end
  endfunction

  // newest state of a line, with every write in the history applied
  function automatic void newest(longint unsigned key, output logic [LINE_W-1:0] data,
                                 output logic [LINE_BYTES-1:0] mask, output logic [7:0] ue,
                                 output logic [7:0] unknown);
    state_after(key, history_size(key), data, mask, ue, unknown);
  endfunction

  // a line with writes still in the history cannot take a backdoor change
  function automatic bit quiet(longint unsigned key, longint oldest_ar);
    fold(key, oldest_ar);
    return history_size(key) == 0;
  endfunction

  // words of a quiet line that now decode uncorrectable
  function automatic void mark_ue(longint unsigned key, logic [7:0] words);
    base_ue[key] = ue_of(key) | words;
    base_unknown[key] = unknown_of(key) & ~words;
  endfunction

  // a quiet line loaded behind the controller with consistent check bytes
  function automatic void preload(longint unsigned key, logic [LINE_W-1:0] data);
    base_data[key] = data;
    base_mask[key] = '1;
    base_ue[key] = '0;
    base_unknown[key] = '0;
  endfunction

  function automatic int history_size(longint unsigned key);
    return history.exists(key) ? history[key].size() : 0;
  endfunction

  // a read segment must equal one state of the line, no older than the writes answered before
  // its AR and no newer than the writes whose data had arrived by its first beat; a state with an
  // uncorrectable word answers SLVERR, whose data is not checked, and one with an unknown word may
  // answer either way
  function automatic bit check_read(longint unsigned key, logic [LINE_W-1:0] beat_data[$],
                                    logic [LINE_BYTES-1:0] beat_lanes[$], bit slverr, longint t_ar,
                                    longint t_read, output bit fully_known, output bit predicted_ue,
                                    output string detail);
    int lowest;
    int highest;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] known;
    logic [7:0] ue;
    logic [7:0] unknown;
    bit match;
    lowest  = 0;
    highest = 0;
    for (int v = 0; v < history_size(key); v++) begin
      if (history[key][v].t_resp < t_ar) lowest = v + 1;
      if (history[key][v].t_data <= t_read) highest = v + 1;
    end
    state_after(key, highest, data, known, ue, unknown);
    fully_known  = &known;
    predicted_ue = 1'b0;
    if (highest < lowest) highest = lowest;
    for (int count = highest; count >= lowest; count--) begin
      state_after(key, count, data, known, ue, unknown);
      if (ue != '0) predicted_ue = 1'b1;
      if (slverr) begin
        match = (ue | unknown) != '0;
      end else begin
        match = ue == '0;
        foreach (beat_data[n]) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (beat_lanes[n][b] && known[b] && beat_data[n][b*8+:8] !== data[b*8+:8]) begin
              match = 1'b0;
            end
          end
        end
      end
      if (match) return 1'b1;
    end
    state_after(key, highest, data, known, ue, unknown);
    detail = "";
    if (slverr) begin
      detail =
          $sformatf(" SLVERR where every word decodes (uncorrectable %b unknown %b)", ue, unknown);
    end else if (ue != '0) begin
      detail = $sformatf(" OKAY where words %b are uncorrectable", ue);
    end else begin
      foreach (beat_data[n]) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (detail.len() < 160 && beat_lanes[n][b] && known[b] &&
              beat_data[n][b*8+:8] !== data[b*8+:8]) begin
            detail = {
              detail,
              $sformatf(
                  " beat %0d byte %0d exp %02h got %02h;", n, b, data[b*8+:8], beat_data[n][b*8+:8]
              )
            };
          end
        end
      end
    end
    detail = {detail, $sformatf(" candidate writes %0d..%0d", lowest, highest)};
    return 1'b0;
  endfunction

  // every line the model holds a state for
  function automatic void line_keys(ref longint unsigned keys[$]);
    bit seen[longint unsigned];
    foreach (base_mask[key]) seen[key] = 1'b1;
    foreach (history[key]) seen[key] = 1'b1;
    foreach (base_ue[key]) seen[key] = 1'b1;
    foreach (base_unknown[key]) seen[key] = 1'b1;
    foreach (seen[key]) keys.push_back(key);
  endfunction

  function automatic void split_key(longint unsigned key, output int unsigned pc,
                                    output int unsigned bank, output int unsigned row,
                                    output int unsigned slot);
    slot = int'(key[SLOT_W-1:0]);
    row  = int'(key[SLOT_W+:MAX_ROW_W]);
    bank = int'(key[SLOT_W+MAX_ROW_W+:MAX_BANK_W]);
    pc   = int'(key[SLOT_W+MAX_ROW_W+MAX_BANK_W]);
  endfunction

  // after a controller reset only later writes are known, and a line written before it may have
  // lost its data or its check bytes
  function automatic void clear();
    foreach (base_mask[key]) base_unknown[key] = '1;
    foreach (history[key]) base_unknown[key] = '1;
    foreach (base_ue[key]) base_unknown[key] = '1;
    base_ue.delete();
    base_data.delete();
    base_mask.delete();
    history.delete();
  endfunction

endmodule
