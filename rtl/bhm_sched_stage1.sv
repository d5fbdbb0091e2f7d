`include "bhm_assert.svh"

module bhm_sched_stage1
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned NUM_ENTRIES = 72
) (
    input logic clk_i,
    input logic rst_ni,

    input logic auto_pre_i,
    input logic dir_write_i,
    input logic [NUM_BANKS-1:0] auto_bank_ok_i,
    input logic [NUM_BANKS-1:0] bank_open_i,
    // banks activated a cycle ago, whose queue hit bits are not yet set
    input logic [NUM_BANKS-1:0] act_bank_i,

    input logic       [NUM_ENTRIES-1:0]                  valid_i,
    input txq_entry_t [NUM_ENTRIES-1:0]                  entries_i,
    input logic       [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_i,
    input logic       [NUM_ENTRIES-1:0]                  head_i,
    // cache lookup blocked, a cycle behind the queue
    input logic       [NUM_ENTRIES-1:0]                  blocked_i,
    input logic       [NUM_ENTRIES-1:0]                  issued_i,

    // per-bank candidates, one cycle behind the queue
    output logic    [NUM_ENTRIES-1:0]                rd_cand_o,
    output logic    [NUM_ENTRIES-1:0]                wr_cand_o,
    output logic    [NUM_ENTRIES-1:0]                act_cand_o,
    output logic    [NUM_ENTRIES-1:0]                pre_cand_o,
    output logic    [NUM_ENTRIES-1:0]                row_starving_o,
    output logic    [NUM_ENTRIES-1:0][NUM_BANKS-1:0] bank_onehot_o,
    output col_op_e [NUM_ENTRIES-1:0]                first_op_o,
    output col_op_e [NUM_ENTRIES-1:0]                second_op_o,
    output logic    [NUM_ENTRIES-1:0]                single_o,
    output logic    [  NUM_BANKS-1:0]                pre_want_o,
    output logic    [  NUM_BANKS-1:0]                bank_hits_o,
    output logic    [  NUM_BANKS-1:0]                bank_req_o,
    output logic                                     rd_ready_any_o,
    output logic                                     wr_ready_any_o,
    output logic                                     wb_ready_any_o,
    output logic                                     rd_hit_any_o,
    output logic                                     wr_hit_any_o,
    output logic                                     rd_head_starving_o,
    output logic                                     wr_head_starving_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);

  // request sets
  logic [NUM_ENTRIES-1:0] fresh;
  logic [NUM_ENTRIES-1:0] rd_req;
  logic [NUM_ENTRIES-1:0] wr_req;
  logic [NUM_ENTRIES-1:0] miss_req;
  logic [NUM_ENTRIES-1:0] miss_cur;
  logic [NUM_ENTRIES-1:0] hit_live;
  logic [NUM_ENTRIES-1:0] hit_open;
  logic [NUM_ENTRIES-1:0] dir_hit_live;
  logic [NUM_ENTRIES-1:0][NUM_BANKS-1:0] bank_onehot;

  logic [NUM_ENTRIES-1:0] waiting;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      // an entry blocked by the cache takes no part, so that its hits cannot keep a
      // write-back that frees the cache from opening its row
      // an entry whose burst waits in the command register has not reached the queue yet
      waiting[i] = valid_i[i] && entries_i[i].phase == BURST_DATA0 && entries_i[i].ready &&
          !issued_i[i];
      fresh[i] = waiting[i] && !blocked_i[i];

      // each set is written out in full, so that the late block flag enters last
      rd_req[i] = waiting[i] && !entries_i[i].write &&
          (entries_i[i].fwd || (entries_i[i].row_hit && !blocked_i[i]));
      wr_req[i] = waiting[i] && entries_i[i].write && entries_i[i].row_hit && !blocked_i[i];
      miss_req[i] = waiting[i] && !entries_i[i].fwd && !entries_i[i].row_hit && !blocked_i[i];
      miss_cur[i] = waiting[i] && !entries_i[i].fwd && !entries_i[i].row_hit &&
          entries_i[i].write == dir_write_i && !blocked_i[i];
      hit_live[i] = valid_i[i] && entries_i[i].phase != BURST_DONE && entries_i[i].row_hit &&
          !entries_i[i].fwd;
      hit_open[i] = hit_live[i] && !blocked_i[i];
      dir_hit_live[i] = hit_open[i] && entries_i[i].write == dir_write_i;
      bank_onehot[i] = '0;
      bank_onehot[i][entries_i[i].bank[BANK_W-1:0]] = 1'b1;
    end
  end

  // same-bank pairs
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] same_bank;

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_pair_row
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_pair_col
      if (i < j) begin : g_upper
        assign same_bank[i][j] = entries_i[i].bank[BANK_W-1:0] == entries_i[j].bank[BANK_W-1:0];
      end else if (i > j) begin : g_lower
        assign same_bank[i][j] = same_bank[j][i];
      end else begin : g_diag
        assign same_bank[i][j] = 1'b0;
      end
    end
  end

  // oldest of each set within its bank
  logic [NUM_ENTRIES-1:0] rd_first;
  logic [NUM_ENTRIES-1:0] wr_first;
  logic [NUM_ENTRIES-1:0] cur_first;
  logic [NUM_ENTRIES-1:0] any_first;
  logic [NUM_ENTRIES-1:0] other_hit;
  logic [NUM_ENTRIES-1:0] older_hit;

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_first
    logic [NUM_ENTRIES-1:0] older_same;
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_term
      assign older_same[j] = same_bank[i][j] && older_i[j][i];
    end
    assign rd_first[i]  = rd_req[i] && (rd_req & older_same) == '0;
    assign wr_first[i]  = wr_req[i] && (wr_req & older_same) == '0;
    assign cur_first[i] = miss_cur[i] && (miss_cur & older_same) == '0;
    assign any_first[i] = miss_req[i] && (miss_req & older_same) == '0;
    assign other_hit[i] = (hit_live & same_bank[i]) != '0;
    assign older_hit[i] = (hit_live & older_same) != '0;
  end

  // bank summaries
  logic [NUM_BANKS-1:0] bank_hits;
  logic [NUM_BANKS-1:0] open_hits;
  logic [NUM_BANKS-1:0] dir_hits;
  logic [NUM_BANKS-1:0] bank_cur_miss;
  logic [NUM_BANKS-1:0] bank_miss;
  logic [NUM_BANKS-1:0] bank_req;

  always_comb begin
    bank_hits     = '0;
    open_hits     = '0;
    dir_hits      = '0;
    bank_cur_miss = '0;
    bank_miss     = '0;
    bank_req      = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (valid_i[i] && entries_i[i].phase != BURST_DONE) bank_req = bank_req | bank_onehot[i];
      if (hit_live[i]) bank_hits = bank_hits | bank_onehot[i];
      if (hit_open[i]) open_hits = open_hits | bank_onehot[i];
      if (dir_hit_live[i]) dir_hits = dir_hits | bank_onehot[i];
      if (miss_cur[i]) bank_cur_miss = bank_cur_miss | bank_onehot[i];
      if (miss_req[i]) bank_miss = bank_miss | bank_onehot[i];
    end
  end

  // a bank serves a miss of the current direction first and opens a row for
  // the other direction only when it has none; a miss of the other direction
  // never closes a row that still has hits, and a starving miss closes one only
  // when none of its hits, of either direction, is older, so two rows of one
  // bank cannot take turns while the direction changes
  logic [NUM_ENTRIES-1:0] miss_first;
  logic [NUM_ENTRIES-1:0] hits_block;

  // bank terms of the row candidates
  logic [  NUM_BANKS-1:0] open_free;
  logic [  NUM_BANKS-1:0] pre_cur_bank;
  logic [  NUM_BANKS-1:0] pre_other_bank;
  logic [  NUM_BANKS-1:0] act_other_bank;

  assign open_free      = bank_open_i & ~act_bank_i;
  assign pre_cur_bank   = open_free & ~dir_hits;
  assign pre_other_bank = open_free & ~bank_cur_miss & ~open_hits;
  assign act_other_bank = ~bank_open_i & ~bank_cur_miss;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      miss_first[i] = cur_first[i] || (any_first[i] && (bank_onehot[i] & bank_cur_miss) == '0);
      if (miss_cur[i]) hits_block[i] = (bank_onehot[i] & dir_hits) != '0;
      else hits_block[i] = (bank_onehot[i] & open_hits) != '0;
    end
  end

  // row candidates and the column commands of each entry; a write-back is one
  // burst, and the read of a read-modify-write or scrub line keeps its row open
  logic [NUM_ENTRIES-1:0] act_cand;
  logic [NUM_ENTRIES-1:0] pre_cand;
  logic [NUM_ENTRIES-1:0] starving;
  logic [NUM_ENTRIES-1:0] auto_pre;
  col_op_e [NUM_ENTRIES-1:0] first_op;
  col_op_e [NUM_ENTRIES-1:0] second_op;
  logic [NUM_ENTRIES-1:0] single;
  logic [NUM_BANKS-1:0] starving_clear;

  always_comb begin
    starving_clear = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      starving[i] = entries_i[i].starving;
      // A miss of the current direction is first in its bank exactly when it is the oldest
      // such miss, and any other miss only in a bank without one. The bank terms are
      // combined before the lookup by the entry's bank, which keeps one lookup on the path.
      if (miss_cur[i]) begin
        act_cand[i] = cur_first[i] && (bank_onehot[i] & bank_open_i) == '0;
        pre_cand[i] = cur_first[i] && ((bank_onehot[i] & pre_cur_bank) != '0 ||
            (starving[i] && !older_hit[i] && (bank_onehot[i] & open_free) != '0));
      end else begin
        act_cand[i] = any_first[i] && (bank_onehot[i] & act_other_bank) != '0;
        pre_cand[i] = any_first[i] && (bank_onehot[i] & pre_other_bank) != '0;
      end
      auto_pre[i] = auto_pre_i && !other_hit[i] && (bank_onehot[i] & auto_bank_ok_i) != '0;
      single[i]   = entries_i[i].etype == ENTRY_CHECK_WB;
      if (cur_first[i] && starving[i] && !older_hit[i]) begin
        starving_clear = starving_clear | bank_onehot[i];
      end
      if (entries_i[i].write) begin
        first_op[i]  = COL_WR;
        second_op[i] = auto_pre[i] && !single[i] ? COL_WRA : COL_WR;
      end else if (entries_i[i].fwd) begin
        first_op[i]  = COL_FWD;
        second_op[i] = COL_FWD;
      end else begin
        first_op[i]  = COL_RD;
        second_op[i] = auto_pre[i] && entries_i[i].etype == ENTRY_READ ? COL_RDA : COL_RD;
      end
    end
  end

  // Banks with a PRE candidate, from the bank summaries rather than from the candidates, to
  // save a reduction over the queue. A bank with a miss of the current direction offers its
  // oldest one, which may close the row unless hits of that direction block it, and any
  // other bank offers its oldest miss, which any open hit blocks.
  logic [NUM_BANKS-1:0] pre_want;

  assign pre_want = bank_open_i & ~act_bank_i & ((bank_cur_miss & ~dir_hits) | starving_clear |
      (~bank_cur_miss & bank_miss & ~open_hits));

  // direction summaries
  logic rd_ready_any;
  logic wr_ready_any;
  logic wb_ready_any;
  logic rd_head_starving;
  logic wr_head_starving;

  always_comb begin
    rd_ready_any     = 1'b0;
    wr_ready_any     = 1'b0;
    wb_ready_any     = 1'b0;
    rd_head_starving = 1'b0;
    wr_head_starving = 1'b0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (fresh[i] && !entries_i[i].write) rd_ready_any = 1'b1;
      if (fresh[i] && entries_i[i].write) wr_ready_any = 1'b1;
      if (fresh[i] && single[i]) wb_ready_any = 1'b1;
      if (head_i[i] && fresh[i] && starving[i] && !entries_i[i].write) rd_head_starving = 1'b1;
      if (head_i[i] && fresh[i] && starving[i] && entries_i[i].write) wr_head_starving = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cand_o          <= '0;
      wr_cand_o          <= '0;
      act_cand_o         <= '0;
      pre_cand_o         <= '0;
      row_starving_o     <= '0;
      bank_onehot_o      <= '0;
      first_op_o         <= {NUM_ENTRIES{COL_NOP}};
      second_op_o        <= {NUM_ENTRIES{COL_NOP}};
      single_o           <= '0;
      pre_want_o         <= '0;
      bank_hits_o        <= '0;
      bank_req_o         <= '0;
      rd_ready_any_o     <= 1'b0;
      wr_ready_any_o     <= 1'b0;
      wb_ready_any_o     <= 1'b0;
      rd_hit_any_o       <= 1'b0;
      wr_hit_any_o       <= 1'b0;
      rd_head_starving_o <= 1'b0;
      wr_head_starving_o <= 1'b0;
    end else begin
      rd_cand_o          <= rd_first;
      wr_cand_o          <= wr_first;
      act_cand_o         <= act_cand;
      pre_cand_o         <= pre_cand;
      row_starving_o     <= starving & miss_first;
      bank_onehot_o      <= bank_onehot;
      first_op_o         <= first_op;
      second_op_o        <= second_op;
      single_o           <= single;
      pre_want_o         <= pre_want;
      bank_hits_o        <= bank_hits | act_bank_i;
      bank_req_o         <= bank_req;
      rd_ready_any_o     <= rd_ready_any;
      wr_ready_any_o     <= wr_ready_any;
      wb_ready_any_o     <= wb_ready_any;
      rd_hit_any_o       <= rd_req != '0;
      wr_hit_any_o       <= wr_req != '0;
      rd_head_starving_o <= rd_head_starving;
      wr_head_starving_o <= wr_head_starving;
    end
  end

  logic [NUM_BANKS-1:0] pre_cand_banks;

  always_comb begin
    pre_cand_banks = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (pre_cand_o[i]) pre_cand_banks = pre_cand_banks | bank_onehot_o[i];
    end
  end

  `BHM_ASSERT(PreWantIsCandidateBanks, pre_want_o == pre_cand_banks)
  `BHM_ASSERT(HitAnyIsFirstAny,
              rd_hit_any_o == (rd_cand_o != '0) && wr_hit_any_o == (wr_cand_o != '0))
  `BHM_ASSERT(CandidateOnePerBankRead, $countones(rd_cand_o) <= NUM_BANKS)
  `BHM_ASSERT(CandidateOnePerBankMiss, $countones(act_cand_o | pre_cand_o) <= NUM_BANKS)
  `BHM_ASSERT(CandidateDisjoint, (act_cand_o & pre_cand_o) == '0)
  `BHM_ASSERT(HeadOneHot, $onehot0(head_i))

  // the row candidates by the rules as stated above, against the combined bank terms
  logic [NUM_ENTRIES-1:0] act_cand_rule;
  logic [NUM_ENTRIES-1:0] pre_cand_rule;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      act_cand_rule[i] = miss_first[i] && (bank_onehot[i] & bank_open_i) == '0;
      pre_cand_rule[i] = miss_first[i] && (bank_onehot[i] & open_free) != '0 &&
          (!hits_block[i] || (starving[i] && miss_cur[i] && !older_hit[i]));
    end
  end

  `BHM_ASSERT(CandidatesFollowRules, act_cand == act_cand_rule && pre_cand == pre_cand_rule)
  `BHM_ASSERT(WriteBackNeverRead, (single_o & rd_cand_o) == '0)

  // the read set leaves the block flag off forwarded reads, which the scheduler never blocks
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry_checks
    `BHM_ASSERT(ForwardNeverBlocked, !(blocked_i[i] && entries_i[i].fwd))
  end

endmodule
