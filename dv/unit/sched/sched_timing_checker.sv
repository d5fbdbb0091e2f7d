module sched_timing_checker
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cfg_timing_t cfg_i,
    input row_cmd_t    row_cmd_i,
    input col_cmd_t    col_cmd_i
);

  localparam int NEVER = -1000000;
  localparam int NUM_GROUPS = NUM_BANKS / BANKS_PER_GROUP;

  int now;
  int errors;
  int checked;

  // bank state
  bit open[NUM_BANKS];
  bit auto_pending[NUM_BANKS];
  int auto_at[NUM_BANKS];
  int t_act[NUM_BANKS];
  int t_closed[NUM_BANKS];
  int t_rd[NUM_BANKS];
  int t_wr[NUM_BANKS];
  int t_refpb[NUM_BANKS];

  // channel state
  int t_act_group[NUM_GROUPS];
  int t_rd_group[NUM_GROUPS];
  int t_wr_group[NUM_GROUPS];
  int faw[4];
  int t_rd_any;
  int t_wr_any;
  int t_ref;
  int t_mrs;

  function automatic int group_of(int bank);
    return bank / BANKS_PER_GROUP;
  endfunction

  function automatic void fail(string rule, int bank);
    errors++;
    $error("timing: %s broken on bank %0d at cycle %0d", rule, bank, now);
  endfunction

  function automatic void need(bit cond, string rule, int bank);
    checked++;
    if (!cond) fail(rule, bank);
  endfunction

  // an auto-precharge takes effect at its own cycle
  function automatic void settle_auto();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (auto_pending[b] && auto_at[b] <= now) begin
        auto_pending[b] = 0;
        open[b] = 0;
        t_closed[b] = auto_at[b];
      end
    end
  endfunction

  function automatic int pre_earliest(int b);
    int t;
    t = t_act[b] + int'(cfg_i.tras);
    if (t_rd[b] + int'(cfg_i.trtp) > t) t = t_rd[b] + int'(cfg_i.trtp);
    if (t_wr[b] + int'(cfg_i.wl) + 1 + int'(cfg_i.twr) > t)
      t = t_wr[b] + int'(cfg_i.wl) + 1 + int'(cfg_i.twr);
    return t;
  endfunction

  function automatic void check_pre(int b, string name);
    need(open[b] && !auto_pending[b], {name, " of an open bank"}, b);
    need(now >= pre_earliest(b), {name, " after tRAS, tRTP and tWR"}, b);
  endfunction

  function automatic void check_act_spacing(int b, string name);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (g == group_of(b)) need(now >= t_act_group[g] + int'(cfg_i.trrd_l), {name, " tRRD_L"}, b);
      else need(now >= t_act_group[g] + int'(cfg_i.trrd_s), {name, " tRRD_S"}, b);
    end
    need(now >= faw[0] + int'(cfg_i.tfaw), {name, " tFAW"}, b);
    need(now >= t_ref + int'(cfg_i.trfc), {name, " after REF tRFC"}, b);
  endfunction

  function automatic void note_act(int b);
    t_act_group[group_of(b)] = now;
    faw[0] = faw[1];
    faw[1] = faw[2];
    faw[2] = faw[3];
    faw[3] = now;
  endfunction

  function automatic void all_closed(string name);
    for (int b = 0; b < NUM_BANKS; b++) begin
      need(!open[b] && !auto_pending[b], {name, " with all banks closed"}, b);
      need(now >= t_closed[b] + int'(cfg_i.trp), {name, " after tRP"}, b);
    end
  endfunction

  function automatic void row_command(row_cmd_t cmd);
    int b;
    b = int'(cmd.bank) % NUM_BANKS;
    if (cmd.op != ROW_NOP) need(now >= t_mrs + int'(cfg_i.tmrd), "tMRD", b);
    unique case (cmd.op)
      ROW_ACT: begin
        need(!open[b] && !auto_pending[b], "ACT to a closed bank", b);
        need(now >= t_closed[b] + int'(cfg_i.trp), "ACT after tRP", b);
        need(now >= t_act[b] + int'(cfg_i.trc), "ACT after tRC", b);
        need(now >= t_refpb[b] + int'(cfg_i.trfcpb), "ACT after tRFCpb", b);
        check_act_spacing(b, "ACT");
        open[b]  = 1;
        t_act[b] = now;
        note_act(b);
      end
      ROW_PRE: begin
        check_pre(b, "PRE");
        open[b] = 0;
        t_closed[b] = now;
      end
      ROW_PREA: begin
        for (int i = 0; i < NUM_BANKS; i++) begin
          need(!auto_pending[i], "PREA with no auto-precharge pending", i);
          if (open[i]) need(now >= pre_earliest(i), "PREA after tRAS, tRTP and tWR", i);
          if (open[i]) t_closed[i] = now;
          open[i] = 0;
        end
      end
      ROW_REF: begin
        all_closed("REF");
        need(now >= t_ref + int'(cfg_i.trfc), "REF after tRFC", b);
        t_ref = now;
      end
      ROW_REFPB: begin
        need(!open[b] && !auto_pending[b], "REFpb of a closed bank", b);
        need(now >= t_closed[b] + int'(cfg_i.trp), "REFpb after tRP", b);
        need(now >= t_refpb[b] + int'(cfg_i.trfcpb), "REFpb after tRFCpb", b);
        check_act_spacing(b, "REFpb");
        t_refpb[b] = now;
        note_act(b);
      end
      ROW_MRS: begin
        all_closed("MRS");
        need(now >= t_ref + int'(cfg_i.trfc), "MRS after tRFC", b);
        t_mrs = now;
      end
      ROW_NOP: ;
      default: fail("unexpected row command", b);
    endcase
  endfunction

  function automatic void col_command(col_cmd_t cmd);
    int b;
    int g;
    bit is_rd;
    bit is_auto;
    b = int'(cmd.bank) % NUM_BANKS;
    g = group_of(b);
    if (cmd.op == COL_NOP || cmd.op == COL_FWD) return;
    if (now < t_mrs + int'(cfg_i.tmrd)) fail("tMRD", b);
    is_rd   = cmd.op == COL_RD || cmd.op == COL_RDA;
    is_auto = cmd.op == COL_RDA || cmd.op == COL_WRA;
    need(open[b] && !auto_pending[b], "column command to an open bank", b);
    need(now >= t_act[b] + int'(cfg_i.trcd), "tRCD", b);
    for (int i = 0; i < NUM_GROUPS; i++) begin
      int last;
      int gap;
      last = is_rd ? t_rd_group[i] : t_wr_group[i];
      gap  = (i == g) ? int'(cfg_i.tccd_l) : int'(cfg_i.tccd_s);
      need(now >= last + gap, is_rd ? "RD to RD tCCD" : "WR to WR tCCD", b);
    end
    if (is_rd) begin
      need(now >= t_wr_any + int'(cfg_i.wl) + 1 + int'(cfg_i.twtr), "WR to RD tWTR", b);
      t_rd[b] = now;
      t_rd_group[g] = now;
      t_rd_any = now;
    end else begin
      need(now >= t_rd_any + int'(cfg_i.trtw), "RD to WR tRTW", b);
      t_wr[b] = now;
      t_wr_group[g] = now;
      t_wr_any = now;
    end
    if (is_auto) begin
      auto_pending[b] = 1;
      auto_at[b] = pre_earliest(b);
    end
  endfunction

  function automatic void clear_state();
    for (int b = 0; b < NUM_BANKS; b++) begin
      open[b] = 0;
      auto_pending[b] = 0;
      auto_at[b] = NEVER;
      t_act[b] = NEVER;
      t_closed[b] = NEVER;
      t_rd[b] = NEVER;
      t_wr[b] = NEVER;
      t_refpb[b] = NEVER;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      t_act_group[g] = NEVER;
      t_rd_group[g]  = NEVER;
      t_wr_group[g]  = NEVER;
    end
    for (int i = 0; i < 4; i++) faw[i] = NEVER;
    t_rd_any = NEVER;
    t_wr_any = NEVER;
    t_ref = NEVER;
    t_mrs = NEVER;
  endfunction

  initial begin
    errors  = 0;
    checked = 0;
    now     = 0;
    clear_state();
  end

  // the device keeps its banks across a controller reset, so the state is only
  // cleared by the testbench between runs through clear()
  always @(posedge clk_i) begin
    now <= now + 1;
    if (rst_ni) begin
      settle_auto();
      row_command(row_cmd_i);
      col_command(col_cmd_i);
    end
  end

  function automatic void clear();
    clear_state();
  endfunction

endmodule
