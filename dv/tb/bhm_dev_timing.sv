`include "bhm_assert.svh"

module bhm_dev_timing
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned PC        = 0
);

  localparam int unsigned NUM_GROUPS = (NUM_BANKS + BANKS_PER_GROUP - 1) / BANKS_PER_GROUP;
  localparam longint NEVER = -(longint'(1) << 40);
  localparam int unsigned FAW_ACTS = 4;

  `BHM_ASSERT_INIT(GroupsWhole, NUM_BANKS % BANKS_PER_GROUP == 0)

  // declaration initializers run before any initial block, so a testbench call at time zero
  // is never overwritten
  cfg_timing_t timing = TIMING_DEFAULT;
  bit          expect_errors = 1'b0;
  int unsigned violation_count = 0;

  // last executed command times
  longint      last_act                [ NUM_BANKS] = '{default: NEVER};
  longint      last_act_like           [ NUM_BANKS] = '{default: NEVER};
  longint      last_pre                [ NUM_BANKS] = '{default: NEVER};
  longint      last_rd                 [ NUM_BANKS] = '{default: NEVER};
  longint      last_wr                 [ NUM_BANKS] = '{default: NEVER};
  longint      refpb_end               [ NUM_BANKS] = '{default: NEVER};
  longint      refpb_limit             [ NUM_BANKS] = '{default: NEVER};
  longint      last_rd_group           [NUM_GROUPS] = '{default: NEVER};
  longint      last_wr_group           [NUM_GROUPS] = '{default: NEVER};
  longint      faw_window              [  FAW_ACTS] = '{default: NEVER};
  int unsigned faw_next = 0;
  longint      last_rd_any = NEVER;
  longint      last_wr_any = NEVER;
  longint      ref_end = NEVER;
  longint      ref_limit = NEVER;
  longint      last_mrs = NEVER;
  longint      last_pde = NEVER;
  longint      last_sre = NEVER;
  longint      last_exit = NEVER;
  int unsigned exit_gap = 0;
  string       exit_name = "PDX";

  function automatic int unsigned group_of(int unsigned bank);
    return bank / BANKS_PER_GROUP;
  endfunction

  function automatic void report(string message);
    violation_count++;
    if (expect_errors) $display("dev pc%0d: expected violation: %s", PC, message);
    else $error("dev pc%0d: %s", PC, message);
  endfunction

  // "since to now >= gap", skipped when since has never happened
  function automatic void need(string rule, string command, int unsigned bank, longint now,
                               string earlier, longint since, longint gap);
    if (since == NEVER) return;
    if (now - since < gap) begin
      report($sformatf(
             "%s: %s bank %0d at cycle %0d is %0d cycles after %s (needs %0d)",
             rule,
             command,
             bank,
             now,
             now - since,
             earlier,
             gap
             ));
    end
  endfunction

  // a refresh that has not ended yet, including its busy extension
  function automatic void need_end(string rule, string command, int unsigned bank, longint now,
                                   string earlier, longint end_time);
    if (end_time == NEVER) return;
    if (now < end_time) begin
      report($sformatf(
             "%s: %s bank %0d at cycle %0d is %0d cycles before %s ends",
             rule,
             command,
             bank,
             now,
             end_time - now,
             earlier
             ));
    end
  endfunction

  function automatic longint write_end_gap(longint extra);
    return longint'(timing.wl) + 1 + extra;
  endfunction

  // earliest legal PRE of one bank
  function automatic longint earliest_pre(int unsigned bank);
    longint earliest;
    longint candidate;
    earliest = NEVER;
    if (last_act[bank] != NEVER) earliest = last_act[bank] + longint'(timing.tras);
    if (last_rd[bank] != NEVER) begin
      candidate = last_rd[bank] + longint'(timing.trtp);
      if (candidate > earliest) earliest = candidate;
    end
    if (last_wr[bank] != NEVER) begin
      candidate = last_wr[bank] + write_end_gap(longint'(timing.twr));
      if (candidate > earliest) earliest = candidate;
    end
    return earliest;
  endfunction

  // rules shared by every executed command
  function automatic void check_common(string command, int unsigned bank, longint now,
                                       bit refresh_exempt);
    need("tMRD", command, bank, now, "MRS", last_mrs, timing.tmrd);
    need(exit_name == "PDX" ? "tXP" : "tXS", command, bank, now, exit_name, last_exit, exit_gap);
    if (!refresh_exempt) need_end("tRFC", command, bank, now, "REF", ref_end);
  endfunction

  function automatic void check_act_like(string command, int unsigned bank, longint now);
    string  rule;
    longint gap;
    for (int unsigned other = 0; other < NUM_BANKS; other++) begin
      if (other == bank || last_act_like[other] == NEVER) continue;
      rule = group_of(other) == group_of(bank) ? "tRRD_L" : "tRRD_S";
      gap  = group_of(other) == group_of(bank) ? longint'(timing.trrd_l) : longint'(timing.trrd_s);
      if (now - last_act_like[other] < gap) begin
        need(rule, command, bank, now, $sformatf("ACT bank %0d", other), last_act_like[other], gap);
      end
    end
    need("tFAW", command, bank, now, "the fourth previous ACT", faw_window[faw_next], timing.tfaw);
  endfunction

  function automatic void check_closed_all(string command, longint now);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      need("tRP", command, bank, now, "PRE", last_pre[bank], timing.trp);
      need_end("tRFCpb", command, bank, now, "REFpb", refpb_end[bank]);
    end
  endfunction

  function automatic void check_bursts_done(string command, longint now);
    need("read burst", command, 0, now, "RD", last_rd_any, longint'(timing.rl) + 1);
    need("write burst", command, 0, now, "WR", last_wr_any, write_end_gap(0));
  endfunction

  // row commands
  function automatic void check_act(int unsigned bank, longint now);
    check_common("ACT", bank, now, 1'b0);
    need("tRP", "ACT", bank, now, "PRE", last_pre[bank], timing.trp);
    need("tRC", "ACT", bank, now, "ACT", last_act[bank], timing.trc);
    need_end("tRFCpb", "ACT", bank, now, "REFpb", refpb_end[bank]);
    check_act_like("ACT", bank, now);
  endfunction

  function automatic void check_refpb(int unsigned bank, longint now);
    check_common("REFpb", bank, now, 1'b0);
    need("tRP", "REFpb", bank, now, "PRE", last_pre[bank], timing.trp);
    need_end("tRFCpb", "REFpb", bank, now, "REFpb", refpb_end[bank]);
    check_act_like("REFpb", bank, now);
  endfunction

  function automatic void check_pre(string command, int unsigned bank, longint now);
    need("tRAS", command, bank, now, "ACT", last_act[bank], timing.tras);
    need("tRTP", command, bank, now, "RD", last_rd[bank], timing.trtp);
    need("tWR", command, bank, now, "WR", last_wr[bank], write_end_gap(longint'(timing.twr)));
  endfunction

  function automatic void check_ref(longint now);
    check_common("REF", 0, now, 1'b0);
    check_closed_all("REF", now);
  endfunction

  function automatic void check_mrs(longint now);
    check_common("MRS", 0, now, 1'b0);
    check_closed_all("MRS", now);
  endfunction

  function automatic void check_pde(longint now);
    check_common("PDE", 0, now, 1'b1);
    check_bursts_done("PDE", now);
  endfunction

  function automatic void check_sre(longint now);
    check_common("SRE", 0, now, 1'b1);
    check_bursts_done("SRE", now);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      need("tRP", "SRE", bank, now, "PRE", last_pre[bank], timing.trp);
    end
  endfunction

  function automatic void check_pdx(longint now);
    check_common("PDX", 0, now, 1'b0);
    need("tPD", "PDX", 0, now, "PDE", last_pde, timing.tpd);
  endfunction

  function automatic void check_srx(longint now);
    check_common("SRX", 0, now, 1'b0);
    need("tCKSRE", "SRX", 0, now, "SRE", last_sre, timing.tcksre);
  endfunction

  // column commands
  function automatic void check_rd(string command, int unsigned bank, longint now);
    check_common(command, bank, now, 1'b0);
    need("tRCD", command, bank, now, "ACT", last_act[bank], timing.trcd);
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (group == group_of(bank)) begin
        need("tCCD_L", command, bank, now, "RD", last_rd_group[group], timing.tccd_l);
      end else begin
        need("tCCD_S", command, bank, now, "RD", last_rd_group[group], timing.tccd_s);
      end
    end
    need("tWTR", command, bank, now, "WR", last_wr_any, write_end_gap(longint'(timing.twtr)));
  endfunction

  function automatic void check_wr(string command, int unsigned bank, longint now);
    check_common(command, bank, now, 1'b0);
    need("tRCD", command, bank, now, "ACT", last_act[bank], timing.trcd);
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (group == group_of(bank)) begin
        need("tCCD_L", command, bank, now, "WR", last_wr_group[group], timing.tccd_l);
      end else begin
        need("tCCD_S", command, bank, now, "WR", last_wr_group[group], timing.tccd_s);
      end
    end
    need("tRTW", command, bank, now, "RD", last_rd_any, timing.trtw);
  endfunction

  // state updates after execution
  function automatic void note_act_like(int unsigned bank, longint now);
    last_act_like[bank] = now;
    faw_window[faw_next] = now;
    faw_next = (faw_next + 1) % FAW_ACTS;
  endfunction

  function automatic void note_act(int unsigned bank, longint now);
    last_act[bank] = now;
    note_act_like(bank, now);
  endfunction

  function automatic void note_refpb(int unsigned bank, longint now, longint end_time,
                                     longint limit);
    refpb_end[bank]   = end_time;
    refpb_limit[bank] = limit;
    note_act_like(bank, now);
  endfunction

  function automatic void note_pre(int unsigned bank, longint when);
    last_pre[bank] = when;
  endfunction

  function automatic void note_ref(longint end_time, longint limit);
    ref_end   = end_time;
    ref_limit = limit;
  endfunction

  // A refresh still running when busy grows ends only once busy falls, or at its own timeout.
  // Busy is high from the next cycle to busy_end without a gap.
  function automatic longint stretched(longint end_time, longint limit, longint now,
                                       longint busy_end);
    if (end_time == NEVER || end_time <= now || end_time > busy_end) return end_time;
    return busy_end + 1 < limit ? busy_end + 1 : limit;
  endfunction

  function automatic void stretch_refreshes(longint now, longint busy_end);
    ref_end = stretched(ref_end, ref_limit, now, busy_end);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      refpb_end[bank] = stretched(refpb_end[bank], refpb_limit[bank], now, busy_end);
    end
  endfunction

  function automatic void note_mrs(longint now);
    last_mrs = now;
  endfunction

  function automatic void note_pde(longint now);
    last_pde = now;
  endfunction

  function automatic void note_sre(longint now);
    last_sre = now;
  endfunction

  function automatic void note_exit(longint now, bit self_refresh);
    last_exit = now;
    exit_gap  = self_refresh ? timing.txs : timing.txp;
    exit_name = self_refresh ? "SRX" : "PDX";
  endfunction

  function automatic void note_rd(int unsigned bank, longint now);
    last_rd[bank] = now;
    last_rd_group[group_of(bank)] = now;
    last_rd_any = now;
  endfunction

  function automatic void note_wr(int unsigned bank, longint now);
    last_wr[bank] = now;
    last_wr_group[group_of(bank)] = now;
    last_wr_any = now;
  endfunction

endmodule
