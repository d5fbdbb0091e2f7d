`include "bhm_assert.svh"

module bhm_sched
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS = 14,
    parameter int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       enable_i,
    input logic       hold_i,
    input logic       host_block_i,
    input cfg_sched_t cfg_sched_i,

    // queue state
    input logic       [NUM_ENTRIES-1:0]                  valid_i,
    input txq_entry_t [NUM_ENTRIES-1:0]                  entries_i,
    input logic       [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_i,
    input logic       [NUM_ENTRIES-1:0]                  head_i,
    input logic       [     QIDX_W-1:0]                  wr_pending_i,
    input logic                                          ins_event_valid_i,
    input logic       [ MAX_BANK_W-1:0]                  ins_event_bank_i,
    input logic       [  MAX_ROW_W-1:0]                  ins_event_row_i,
    input logic                                          ins_event_conflict_i,

    // check-burst cache lookup, registered in step with stage 1
    input logic [NUM_ENTRIES-1:0]                chk_hit_i,
    input logic [NUM_ENTRIES-1:0]                chk_fill_i,
    input logic [NUM_ENTRIES-1:0]                chk_block_i,
    input logic [NUM_ENTRIES-1:0][CBC_IDX_W-1:0] chk_idx_i,
    input logic                                  cbc_stall_i,

    // tracker readiness
    input logic [NUM_BANKS-1:0]               bank_open_i,
    input logic [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_i,
    input logic [NUM_BANKS-1:0]               act_ok_i,
    input logic [NUM_BANKS-1:0]               pre_ok_i,
    input logic [NUM_BANKS-1:0]               rd_ok_i,
    input logic [NUM_BANKS-1:0]               wr_ok_i,
    input logic                               prea_ok_i,
    input logic                               ref_ok_i,
    input logic                               mrs_ok_i,
    input logic [NUM_BANKS-1:0]               refpb_ok_i,
    input logic                               pde_ok_i,
    input logic                               pdx_ok_i,
    input logic                               sre_ok_i,
    input logic                               srx_ok_i,

    // initialization
    input  logic     init_cmd_valid_i,
    input  row_cmd_t init_cmd_i,
    output logic     init_cmd_ready_o,

    // recovery and replay commands of the PHY port, in place of the scheduler's
    input logic       replay_active_i,
    input row_cmd_t   replay_row_cmd_i,
    input col_issue_t replay_col_issue_i,

    // refresh
    input  logic                     ref_req_valid_i,
    input  row_cmd_t                 ref_req_cmd_i,
    input  logic                     ref_req_urgent_i,
    output logic                     ref_req_gnt_o,
    input  logic     [NUM_BANKS-1:0] ref_hold_i,

    // weak-row requests
    input  logic     wk_req_valid_i,
    input  row_cmd_t wk_req_cmd_i,
    input  logic     wk_req_urgent_i,
    input  logic     wk_req_high_i,
    output logic     wk_req_gnt_o,

    input logic rd_credit_ok_i,
    input logic fwd_credit_ok_i,

    // commands chosen in the previous cycle, replayed ones included
    output row_cmd_t   row_cmd_o,
    output col_issue_t col_issue_o,

    // the same commands decoded for the tracker's masks: the bank of an ACT, PRE or REFPB,
    // the class of the row command, and the bank and kind of an RD or WR
    output logic [NUM_BANKS-1:0] row_flight_bank_o,
    output logic                 row_flight_act_o,
    output logic                 row_flight_pc_o,
    output logic                 row_flight_prea_o,
    output logic [NUM_BANKS-1:0] col_flight_bank_o,
    output logic                 col_flight_rd_o,
    output logic                 col_flight_wr_o,
    output logic                 col_flight_auto_o,

    // the scheduler's own commands of the previous cycle, and the column entry one-hot
    output row_cmd_t                     own_row_cmd_o,
    output col_issue_t                   own_col_issue_o,
    output logic       [NUM_ENTRIES-1:0] issue_entry_o,

    // later bursts of a pick still to go
    output logic cont_pending_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);

  // command classes as the tracker masks them
  function automatic logic row_bank_op(row_op_e op);
    return op inside {ROW_ACT, ROW_PRE, ROW_REFPB};
  endfunction

  function automatic logic row_channel_op(row_op_e op);
    return op inside {ROW_PREA, ROW_REF, ROW_MRS, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX};
  endfunction

  function automatic logic [NUM_BANKS-1:0] row_bank_onehot(row_op_e op, logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] onehot;
    onehot = '0;
    if (row_bank_op(op)) onehot[bank] = 1'b1;
    return onehot;
  endfunction

  function automatic logic col_rd_op(col_op_e op);
    return op == COL_RD || op == COL_RDA;
  endfunction

  function automatic logic col_wr_op(col_op_e op);
    return op == COL_WR || op == COL_WRA;
  endfunction

  function automatic logic col_auto_op(col_op_e op);
    return op == COL_RDA || op == COL_WRA;
  endfunction

  // this cycle's choice, ahead of the command register
  row_cmd_t                     row_choice;
  col_issue_t                   col_choice;
  logic       [NUM_ENTRIES-1:0] issue_choice;
  logic                         ref_gnt;
  logic                         wk_gnt;
  logic                         init_take;

  // a hold from the PHY port stops every choice, initialization commands included
  logic                         run;

  assign run = enable_i && !hold_i;

  // The later bursts of a pick go out even when the scheduler has just been
  // disabled, because the power unit waits for them before it stops the port.
  logic cont_run;

  assign cont_run = !hold_i;
  localparam int unsigned BATCH_W = 6;
  localparam int unsigned IDLE_W = 10;

  // cache lookup blocked, forwarded reads excepted
  logic [NUM_ENTRIES-1:0] blocked;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      blocked[i] = chk_block_i[i] && !entries_i[i].fwd;
    end
  end

  // Stage 1 sees the open banks with the row command in the register applied, so that a bank
  // precharged in one cycle has an ACT candidate two cycles later, at the minimum tRP.
  row_cmd_t                   row_cmd_q;
  logic     [NUM_ENTRIES-1:0] issue_entry_q;
  logic     [  NUM_BANKS-1:0] bank_open_flight;

  always_comb begin
    bank_open_flight = bank_open_i;
    if (row_cmd_q.op == ROW_PREA || row_cmd_q.op == ROW_REF) bank_open_flight = '0;
    if (row_cmd_q.op == ROW_PRE) bank_open_flight[row_cmd_q.bank[BANK_W-1:0]] = 1'b0;
    if (row_cmd_q.op == ROW_ACT) bank_open_flight[row_cmd_q.bank[BANK_W-1:0]] = 1'b1;
  end

  // stage 1
  logic    [NUM_ENTRIES-1:0]                rd_cand_q;
  logic    [NUM_ENTRIES-1:0]                wr_cand_q;
  logic    [NUM_ENTRIES-1:0]                act_cand_q;
  logic    [NUM_ENTRIES-1:0]                pre_cand_q;
  logic    [NUM_ENTRIES-1:0]                row_starving_q;
  col_op_e [NUM_ENTRIES-1:0]                first_op_q;
  col_op_e [NUM_ENTRIES-1:0]                second_op_q;
  logic    [NUM_ENTRIES-1:0]                single_q;
  logic    [  NUM_BANKS-1:0]                pre_want_q;
  logic    [  NUM_BANKS-1:0]                bank_hits_q;
  logic    [  NUM_BANKS-1:0]                bank_req_q;
  logic                                     rd_ready_any_q;
  logic                                     wr_ready_any_q;
  logic                                     wb_ready_any_q;
  logic                                     rd_hit_any_q;
  logic                                     wr_hit_any_q;
  logic                                     rd_head_starving_q;
  logic                                     wr_head_starving_q;
  logic    [  NUM_BANKS-1:0]                auto_bank_ok;
  logic    [  NUM_BANKS-1:0]                act_bank;
  logic                                     dir_write_q;

  // bank of each entry as stage 1 saw it; a candidate cannot have left its
  // entry since then, so the picks use this register and keep the bank decode
  // of the queue entries off their paths
  logic    [NUM_ENTRIES-1:0][NUM_BANKS-1:0] bank_onehot_q;

  bhm_sched_stage1 #(
      .NUM_BANKS  (NUM_BANKS),
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_stage1 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .auto_pre_i        (cfg_sched_i.auto_pre),
      .dir_write_i       (dir_write_q),
      .auto_bank_ok_i    (auto_bank_ok),
      .bank_open_i       (bank_open_flight),
      .act_bank_i        (act_bank),
      .valid_i           (valid_i),
      .entries_i         (entries_i),
      .older_i           (older_i),
      .head_i            (head_i),
      .blocked_i         (blocked),
      .issued_i          (issue_entry_q),
      .rd_cand_o         (rd_cand_q),
      .wr_cand_o         (wr_cand_q),
      .act_cand_o        (act_cand_q),
      .pre_cand_o        (pre_cand_q),
      .row_starving_o    (row_starving_q),
      .bank_onehot_o     (bank_onehot_q),
      .first_op_o        (first_op_q),
      .second_op_o       (second_op_q),
      .single_o          (single_q),
      .pre_want_o        (pre_want_q),
      .bank_hits_o       (bank_hits_q),
      .bank_req_o        (bank_req_q),
      .rd_ready_any_o    (rd_ready_any_q),
      .wr_ready_any_o    (wr_ready_any_q),
      .wb_ready_any_o    (wb_ready_any_q),
      .rd_hit_any_o      (rd_hit_any_q),
      .wr_hit_any_o      (wr_hit_any_q),
      .rd_head_starving_o(rd_head_starving_q),
      .wr_head_starving_o(wr_head_starving_q)
  );

  // later bursts of the picked entry, issued in order
  col_issue_t                   cont_q;
  col_issue_t                   cont_d;
  col_issue_t                   cont_next_q;
  col_issue_t                   cont_next_d;
  logic                         cont_valid_q;
  logic                         cont_valid_d;
  logic                         cont_more_q;
  logic                         cont_more_d;
  logic       [  NUM_BANKS-1:0] cont_bank_q;
  logic       [  NUM_BANKS-1:0] cont_bank_d;
  logic                         cont_ready;
  logic       [NUM_ENTRIES-1:0] prev_pick_q;
  logic       [NUM_ENTRIES-1:0] cont_pick_q;

  always_comb begin
    unique case (cont_q.op)
      COL_RD, COL_RDA: cont_ready = rd_ok_i[cont_q.bank[BANK_W-1:0]] && rd_credit_ok_i;
      COL_WR, COL_WRA: cont_ready = wr_ok_i[cont_q.bank[BANK_W-1:0]];
      default:         cont_ready = 1'b1;
    endcase
  end

  // a refresh precharge is granted only once it has been held for a cycle, so
  // that the column pick can mask its bank from a register
  logic [BANK_W-1:0] ref_bank;
  logic ref_ready;
  logic [NUM_BANKS-1:0] ref_pre_bank;
  logic [NUM_BANKS-1:0] ref_pre_bank_q;
  logic ref_prea;
  logic ref_prea_q;

  assign ref_bank = ref_req_cmd_i.bank[BANK_W-1:0];
  assign ref_prea = ref_req_valid_i && ref_req_cmd_i.op == ROW_PREA;

  always_comb begin
    ref_pre_bank = '0;
    if (ref_req_valid_i && ref_req_cmd_i.op == ROW_PRE) ref_pre_bank[ref_bank] = 1'b1;
    unique case (ref_req_cmd_i.op)
      ROW_PRE: ref_ready = pre_ok_i[ref_bank] && ref_pre_bank_q[ref_bank] && !cont_bank_q[ref_bank];
      ROW_PREA: ref_ready = prea_ok_i && ref_prea_q && !cont_valid_q;
      ROW_REF: ref_ready = ref_ok_i;
      ROW_REFPB: ref_ready = refpb_ok_i[ref_bank];
      default: ref_ready = 1'b0;
    endcase
    ref_ready = ref_ready && ref_req_valid_i && run;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pre_bank_q <= '0;
      ref_prea_q     <= 1'b0;
    end else begin
      ref_pre_bank_q <= ref_pre_bank;
      ref_prea_q     <= ref_prea;
    end
  end

  // banks that may take a precharge are kept out of the column pick
  logic [NUM_BANKS-1:0] close_want_q;
  logic [NUM_BANKS-1:0] col_block;
  logic [NUM_BANKS-1:0] bank_rd_ready;
  logic [NUM_BANKS-1:0] bank_wr_ready;

  // an urgent refresh owns the banks it holds, and host activations wait, so that tRTP,
  // tWR and the four-activation window cannot keep it past the postponement limit
  logic ref_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ref_urgent_q <= 1'b0;
    else ref_urgent_q <= ref_req_urgent_i;
  end

  // weak-row requests; a weak PRE closes a bank with queued hits only when urgent, and one
  // without hits at the high level, and like a refresh PRE it waits a cycle for the column mask
  logic [BANK_W-1:0] wk_bank;
  logic wk_act;
  logic wk_pre_allowed;
  logic [NUM_BANKS-1:0] wk_pre_bank;
  logic [NUM_BANKS-1:0] wk_pre_bank_q;
  logic wk_ready;
  logic wk_urgent_ready;
  logic wk_high_ready;
  logic wk_idle_ready;

  // an urgent weak-row entry owns its bank, and host activations of that bank
  // wait; an urgent refresh stops them all, and both share one register
  logic [NUM_BANKS-1:0] act_block_q;
  logic [NUM_BANKS-1:0] wk_hold;

  assign wk_bank = wk_req_cmd_i.bank[BANK_W-1:0];
  assign wk_act = wk_req_cmd_i.op == ROW_ACT;
  assign wk_pre_allowed = wk_req_urgent_i || (wk_req_high_i && !bank_hits_q[wk_bank]);

  always_comb begin
    wk_hold = '0;
    if (wk_req_valid_i && wk_req_urgent_i) wk_hold[wk_bank] = 1'b1;
    wk_pre_bank = '0;
    if (wk_req_valid_i && wk_req_cmd_i.op == ROW_PRE && wk_pre_allowed) wk_pre_bank[wk_bank] = 1'b1;
    unique case (wk_req_cmd_i.op)
      ROW_ACT: wk_ready = act_ok_i[wk_bank] && !ref_hold_i[wk_bank] && !ref_urgent_q;
      ROW_PRE:
      wk_ready = pre_ok_i[wk_bank] && wk_pre_bank[wk_bank] && wk_pre_bank_q[wk_bank] &&
          !cont_bank_q[wk_bank];
      default: wk_ready = 1'b0;
    endcase
    wk_ready        = wk_ready && wk_req_valid_i && run;
    wk_urgent_ready = wk_ready && wk_req_urgent_i;
    wk_high_ready   = wk_ready && wk_req_high_i;

    // at normal priority only an ACT into a bank that no host request waits for
    wk_idle_ready   = wk_ready && wk_act && !bank_req_q[wk_bank];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk_pre_bank_q <= '0;
      act_block_q   <= '0;
    end else begin
      wk_pre_bank_q <= wk_pre_bank;
      act_block_q   <= wk_hold | {NUM_BANKS{ref_req_urgent_i}};
    end
  end

  // the sources other than stage 1 share one register, so that a blocked bank
  // reaches the column pick one gate from a flop
  logic [NUM_BANKS-1:0] row_owner_q;

  always_comb begin
    col_block     = pre_want_q | row_owner_q;
    bank_rd_ready = rd_ok_i & ~col_block;
    bank_wr_ready = wr_ok_i & ~col_block;
  end

  // burst sequence of each entry, from registers only: a read that needs its
  // check burst starts with it, a write-back is the check burst alone
  logic [NUM_ENTRIES-1:0] fill;
  logic [NUM_ENTRIES-1:0][COL_W-1:0] lead_col;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      fill[i] = chk_fill_i[i] && first_op_q[i] == COL_RD;
      lead_col[i] = fill[i] || single_q[i] ?
          COL_W'(CHECK_COL_BASE) | COL_W'(entries_i[i].slot[SLOT_W-1:2]) :
          {entries_i[i].slot, 1'b0};
    end
  end

  // column pick
  logic [NUM_ENTRIES-1:0] col_req;
  logic [NUM_ENTRIES-1:0] col_pick;
  logic                   col_enable;

  // both directions are formed ahead of the direction select, which keeps that
  // register off the bank lookup
  logic [NUM_ENTRIES-1:0] col_req_rd;
  logic [NUM_ENTRIES-1:0] col_req_wr;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      col_req_wr[i] = wr_cand_q[i] && (bank_onehot_q[i] & bank_wr_ready) != '0;
      col_req_rd[i] = rd_cand_q[i] &&
          (entries_i[i].fwd ? fwd_credit_ok_i : (bank_onehot_q[i] & bank_rd_ready) != '0);
      // A read may attach to a write after stage 1 picked it, so ready is checked again.
      // Stage 1 leaves out the entry in the command register, but not the previous pick.
      col_req[i] = (dir_write_q ? col_req_wr[i] : col_req_rd[i]) && entries_i[i].ready &&
          !prev_pick_q[i] && !blocked[i];
    end
  end

  // Terms shared by every request gate the pick instead, which keeps them off the age
  // compare. The read credit is one of them, because a forward credit is only given
  // with a read credit.
  assign col_enable = run && !cont_valid_q && !host_block_i && (dir_write_q || rd_credit_ok_i);

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_col_pick
    logic [NUM_ENTRIES-1:0] older_req;
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_term
      assign older_req[j] = col_req[j] && older_i[j][i];
    end
    assign col_pick[i] = col_enable && col_req[i] && older_req == '0;
  end

  // column command mux, an and-or over the one-hot pick
  col_issue_t lead_burst;
  col_issue_t next_burst;
  col_issue_t last_burst;
  logic [2:0] lead_op;
  logic [2:0] last_op;
  logic [COL_W-1:0] lead_col_pick;
  logic pick_fill;
  logic pick_single;
  logic pick_alloc;
  logic pick_retry;
  logic [2:0] pick_etype;
  logic [CBC_IDX_W-1:0] pick_cidx;
  logic [MAX_BANK_W-1:0] pick_bank;
  logic [MAX_ROW_W-1:0] pick_row;
  logic [SLOT_W-1:0] pick_slot;
  logic [QIDX_W-1:0] pick_qidx;
  logic [ROB_IDX_W-1:0] pick_rob;
  logic [WDB_IDX_W-1:0] pick_wdb;

  always_comb begin
    lead_op       = '0;
    last_op       = '0;
    lead_col_pick = '0;
    pick_fill     = 1'b0;
    pick_single   = 1'b0;
    pick_alloc    = 1'b0;
    pick_retry    = 1'b0;
    pick_etype    = '0;
    pick_cidx     = '0;
    pick_bank     = '0;
    pick_row      = '0;
    pick_slot     = '0;
    pick_qidx     = '0;
    pick_rob      = '0;
    pick_wdb      = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      lead_op       = lead_op | ({3{col_pick[i]}} & first_op_q[i]);
      last_op       = last_op | ({3{col_pick[i]}} & second_op_q[i]);
      lead_col_pick = lead_col_pick | ({COL_W{col_pick[i]}} & lead_col[i]);
      pick_fill     = pick_fill | (col_pick[i] && fill[i]);
      pick_single   = pick_single | (col_pick[i] && single_q[i]);
      pick_alloc    = pick_alloc | (col_pick[i] && !chk_hit_i[i]);
      pick_retry    = pick_retry | (col_pick[i] && entries_i[i].retried);
      pick_etype    = pick_etype | ({3{col_pick[i]}} & entries_i[i].etype);
      pick_cidx     = pick_cidx | ({CBC_IDX_W{col_pick[i]}} & chk_idx_i[i]);
      pick_bank     = pick_bank | ({MAX_BANK_W{col_pick[i]}} & entries_i[i].bank);
      pick_row      = pick_row | ({MAX_ROW_W{col_pick[i]}} & entries_i[i].row);
      pick_slot     = pick_slot | ({SLOT_W{col_pick[i]}} & entries_i[i].slot);
      pick_qidx     = pick_qidx | ({QIDX_W{col_pick[i]}} & QIDX_W'(i));
      pick_rob      = pick_rob | ({ROB_IDX_W{col_pick[i]}} & entries_i[i].rob_idx);
      pick_wdb      = pick_wdb | ({WDB_IDX_W{col_pick[i]}} & entries_i[i].wdb_idx);
    end

    lead_burst = '{
        op: col_op_e'(lead_op),
        bank: pick_bank,
        col: lead_col_pick,
        qidx: pick_qidx,
        rob_idx: pick_rob,
        wdb_idx: pick_wdb,
        half: 1'b0,
        last: pick_single,
        first: 1'b1,
        check: pick_fill | pick_single,
        alloc: pick_alloc,
        retry: pick_retry,
        etype: entry_type_e'(pick_etype),
        cidx: pick_cidx,
        row: pick_row
    };
    next_burst = lead_burst;
    next_burst.op = col_op_e'(pick_fill ? lead_op : last_op);
    next_burst.col = {pick_slot, !pick_fill};
    next_burst.half = !pick_fill;
    next_burst.last = !pick_fill;
    next_burst.first = 1'b0;
    next_burst.check = 1'b0;
    last_burst = next_burst;
    last_burst.op = col_op_e'(last_op);
    last_burst.col = {pick_slot, 1'b1};
    last_burst.half = 1'b1;
    last_burst.last = 1'b1;
  end

  // A picked entry always has an opcode, so the three opcode bits stand in for the OR over
  // the pick. The lead burst is zero without a pick, apart from its first flag, which keeps
  // that OR off the path of the other fields.
  logic pick_any;
  logic col_pick_more;

  assign pick_any = lead_op != '0;
  assign col_pick_more = (col_pick & ~single_q) != '0;

  // bank of the waiting bursts, one-hot
  logic [NUM_BANKS-1:0] pick_bank_onehot;

  always_comb begin
    pick_bank_onehot = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (col_pick[i]) pick_bank_onehot[entries_i[i].bank[BANK_W-1:0]] = 1'b1;
    end
    cont_bank_d = '0;
    if (cont_valid_d) cont_bank_d = cont_valid_q ? cont_bank_q : pick_bank_onehot;
  end

  // decode of the lead burst, formed from the entries' registers beside the command mux
  logic [NUM_BANKS-1:0] pick_flight_bank;
  logic                 pick_flight_rd;
  logic                 pick_flight_wr;
  logic                 pick_flight_auto;

  always_comb begin
    pick_flight_bank = '0;
    pick_flight_rd   = 1'b0;
    pick_flight_wr   = 1'b0;
    pick_flight_auto = 1'b0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (col_pick[i] && (col_rd_op(first_op_q[i]) || col_wr_op(first_op_q[i]))) begin
        pick_flight_bank = pick_flight_bank | bank_onehot_q[i];
      end
      pick_flight_rd   = pick_flight_rd | (col_pick[i] && col_rd_op(first_op_q[i]));
      pick_flight_wr   = pick_flight_wr | (col_pick[i] && col_wr_op(first_op_q[i]));
      pick_flight_auto = pick_flight_auto | (col_pick[i] && col_auto_op(first_op_q[i]));
    end
  end

  logic [NUM_BANKS-1:0] col_choice_bank;
  logic                 col_choice_rd;
  logic                 col_choice_wr;
  logic                 col_choice_auto;

  always_comb begin
    col_choice      = '0;
    col_choice_bank = '0;
    col_choice_rd   = 1'b0;
    col_choice_wr   = 1'b0;
    col_choice_auto = 1'b0;
    cont_d          = cont_q;
    cont_next_d     = cont_next_q;
    cont_valid_d    = cont_valid_q;
    cont_more_d     = cont_more_q;
    if (cont_valid_q) begin
      if (cont_ready && cont_run) begin
        col_choice      = cont_q;
        col_choice_rd   = col_rd_op(cont_q.op);
        col_choice_wr   = col_wr_op(cont_q.op);
        col_choice_auto = col_auto_op(cont_q.op);
        if (col_choice_rd || col_choice_wr) col_choice_bank = cont_bank_q;
        cont_d       = cont_next_q;
        cont_valid_d = cont_more_q;
        cont_more_d  = 1'b0;
      end
    end else begin
      // without a pick the continuation takes the empty bursts, which nothing reads
      col_choice       = lead_burst;
      col_choice.first = pick_any;
      col_choice_bank  = pick_flight_bank;
      col_choice_rd    = pick_flight_rd;
      col_choice_wr    = pick_flight_wr;
      col_choice_auto  = pick_flight_auto;
      cont_d           = next_burst;
      cont_next_d      = last_burst;
      cont_valid_d     = col_pick_more;
      cont_more_d      = pick_fill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cont_q       <= '0;
      cont_next_q  <= '0;
      cont_valid_q <= 1'b0;
      cont_more_q  <= 1'b0;
      cont_bank_q  <= '0;
      prev_pick_q  <= '0;
      cont_pick_q  <= '0;
    end else begin
      cont_q       <= cont_d;
      cont_next_q  <= cont_next_d;
      cont_valid_q <= cont_valid_d;
      cont_more_q  <= cont_more_d;
      cont_bank_q  <= cont_bank_d;
      prev_pick_q  <= cont_valid_q ? '0 : col_pick;
      if (!cont_valid_q) cont_pick_q <= col_pick;
    end
  end

  // the queue takes the entry one-hot, which is shorter than decoding qidx
  assign issue_choice = col_pick |
      (cont_pick_q & {NUM_ENTRIES{cont_valid_q && cont_ready && cont_run}});
  assign cont_pending_o = cont_valid_q;

  // row pick among queue entries
  logic [NUM_ENTRIES-1:0] act_ready;
  logic [NUM_ENTRIES-1:0] pre_ready;
  logic [NUM_ENTRIES-1:0] row_req;
  logic [NUM_ENTRIES-1:0] row_pick;
  logic                   row_enable;
  logic                   starving_ready;

  // as for the column pick, the terms shared by every request gate the pick
  assign row_enable = run && !host_block_i;

  logic [NUM_BANKS-1:0] act_bank_ready;
  logic [NUM_BANKS-1:0] pre_bank_ready;

  always_comb begin
    act_bank_ready = act_ok_i & ~ref_hold_i & ~act_block_q;
    pre_bank_ready = pre_ok_i & ~cont_bank_q;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      act_ready[i] = act_cand_q[i] && (bank_onehot_q[i] & act_bank_ready) != '0;
      pre_ready[i] = pre_cand_q[i] && (bank_onehot_q[i] & pre_bank_ready) != '0;
      row_req[i]   = act_ready[i] || pre_ready[i];
    end
    starving_ready = row_enable && (row_req & row_starving_q) != '0;
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_row_pick
    logic [NUM_ENTRIES-1:0] older_req;
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_term
      assign older_req[j] = row_req[j] && older_i[j][i];
    end
    assign row_pick[i] = row_enable && row_req[i] && older_req == '0;
  end

  row_cmd_t entry_row_cmd;
  logic [MAX_BANK_W-1:0] row_pick_bank;
  logic [MAX_ROW_W-1:0] row_pick_row;
  logic row_pick_act;

  always_comb begin
    row_pick_bank = '0;
    row_pick_row  = '0;
    row_pick_act  = 1'b0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      row_pick_bank = row_pick_bank | ({MAX_BANK_W{row_pick[i]}} & entries_i[i].bank);
      row_pick_row  = row_pick_row | ({MAX_ROW_W{row_pick[i]}} & entries_i[i].row);
      row_pick_act  = row_pick_act | (row_pick[i] && act_cand_q[i]);
    end
    entry_row_cmd = '{
        op: row_pick_act ? ROW_ACT : ROW_PRE,
        bank: row_pick_bank,
        row: row_pick_act ? row_pick_row : '0,
        par: 1'b0
    };
  end

  // bank of the row pick, one-hot, for the decode of the commands in flight
  logic [NUM_BANKS-1:0] row_pick_onehot;

  always_comb begin
    row_pick_onehot = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      row_pick_onehot = row_pick_onehot | ({NUM_BANKS{row_pick[i]}} & bank_onehot_q[i]);
    end
  end

  // idle close, lowest priority
  logic [NUM_BANKS-1:0] close_req;
  logic [NUM_BANKS-1:0] close_gnt;
  logic [   BANK_W-1:0] close_bank;
  logic                 close_valid;
  logic                 close_taken;

  assign close_req = close_want_q & pre_ok_i & ~cont_bank_q & {NUM_BANKS{run}};

  bhm_rr_arb #(
      .N(NUM_BANKS)
  ) u_close_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (close_req),
      .advance_i(close_taken),
      .gnt_o    (close_gnt),
      .gnt_idx_o(close_bank),
      .valid_o  (close_valid)
  );

  // init command readiness
  logic init_ok;

  always_comb begin
    unique case (init_cmd_i.op)
      ROW_MRS:  init_ok = mrs_ok_i;
      ROW_PREA: init_ok = prea_ok_i;
      ROW_REF:  init_ok = ref_ok_i;
      ROW_PDE:  init_ok = pde_ok_i;
      ROW_PDX:  init_ok = pdx_ok_i;
      ROW_SRE:  init_ok = sre_ok_i;
      ROW_SRX:  init_ok = srx_ok_i;
      default:  init_ok = 1'b0;
    endcase
  end

  assign init_take = init_cmd_valid_i && init_ok && !enable_i && !hold_i;

  // row slot priority; the row pick is not empty when any entry requests
  logic entry_row_valid;

  assign entry_row_valid = row_enable && row_req != '0;

  row_cmd_t wk_row_cmd;

  assign wk_row_cmd = '{
          op: wk_act ? ROW_ACT : ROW_PRE,
          bank: MAX_BANK_W'(wk_bank),
          row: wk_act ? wk_req_cmd_i.row : '0,
          par: 1'b0
      };

  // The decode of the row command is taken from each source ahead of the priority mux, so
  // that it adds no gate after the mux.
  logic [NUM_BANKS-1:0] init_flight_bank;
  logic [NUM_BANKS-1:0] ref_flight_bank;
  logic [NUM_BANKS-1:0] wk_flight_bank;
  logic [NUM_BANKS-1:0] row_choice_bank;
  logic                 row_choice_act;
  logic                 row_choice_pc;
  logic                 row_choice_prea;

  assign init_flight_bank = row_bank_onehot(init_cmd_i.op, init_cmd_i.bank[BANK_W-1:0]);
  assign ref_flight_bank  = row_bank_onehot(ref_req_cmd_i.op, ref_bank);

  always_comb begin
    wk_flight_bank          = '0;
    wk_flight_bank[wk_bank] = 1'b1;
  end

  // The priority only forms a one-hot select, and the sources meet in one and-or after it,
  // so that the row pick, which settles last, passes no chain of muxes.
  logic take_init;
  logic take_ref;
  logic take_wk;
  logic take_entry;
  logic take_close;

  always_comb begin
    take_init  = 1'b0;
    take_ref   = 1'b0;
    take_wk    = 1'b0;
    take_entry = 1'b0;
    take_close = 1'b0;
    if (!run) take_init = init_take;
    else if (ref_ready && ref_req_urgent_i) take_ref = 1'b1;
    else if (wk_urgent_ready || wk_high_ready) take_wk = 1'b1;
    else if (starving_ready) take_entry = 1'b1;
    else if (ref_ready) take_ref = 1'b1;
    else if (entry_row_valid) take_entry = 1'b1;
    else if (wk_idle_ready) take_wk = 1'b1;
    else if (close_valid) take_close = 1'b1;
  end

  localparam int unsigned ROW_CMD_W = $bits(row_cmd_t);

  row_cmd_t close_row_cmd;

  assign close_row_cmd = '{op: ROW_PRE, bank: MAX_BANK_W'(close_bank), row: '0, par: 1'b0};

  always_comb begin
    row_choice = ({ROW_CMD_W{take_init}} & init_cmd_i) | ({ROW_CMD_W{take_ref}} & ref_req_cmd_i) |
        ({ROW_CMD_W{take_wk}} & wk_row_cmd) | ({ROW_CMD_W{take_entry}} & entry_row_cmd) |
        ({ROW_CMD_W{take_close}} & close_row_cmd);
    row_choice.par = 1'b0;

    row_choice_bank = ({NUM_BANKS{take_init}} & init_flight_bank) |
        ({NUM_BANKS{take_ref}} & ref_flight_bank) | ({NUM_BANKS{take_wk}} & wk_flight_bank) |
        ({NUM_BANKS{take_entry}} & row_pick_onehot) | ({NUM_BANKS{take_close}} & close_gnt);
    row_choice_act = (take_init && (init_cmd_i.op == ROW_ACT || init_cmd_i.op == ROW_REFPB)) ||
        (take_ref && (ref_req_cmd_i.op == ROW_ACT || ref_req_cmd_i.op == ROW_REFPB)) ||
        (take_wk && wk_act) || (take_entry && row_pick_act);
    row_choice_pc = (take_init && row_channel_op(init_cmd_i.op)) ||
        (take_ref && row_channel_op(ref_req_cmd_i.op));
    row_choice_prea = (take_init && init_cmd_i.op == ROW_PREA) || (take_ref && ref_prea);

    ref_gnt = take_ref;
    wk_gnt = take_wk;
    close_taken = take_close;
  end

  `BHM_ASSERT(RowTakeOneHot, $onehot0({take_init, take_ref, take_wk, take_entry, take_close}))

  // Command register. Every unit takes the commands from here, a cycle after the choice, and
  // the tracker masks its readiness for them until it has counted them. Recovery and replay
  // commands pass the same register.
  col_issue_t col_issue_q;
  logic       ref_gnt_q;
  logic       wk_gnt_q;
  logic       init_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cmd_q     <= '0;
      col_issue_q   <= '0;
      issue_entry_q <= '0;
      ref_gnt_q     <= 1'b0;
      wk_gnt_q      <= 1'b0;
      init_take_q   <= 1'b0;
    end else begin
      row_cmd_q     <= replay_active_i ? replay_row_cmd_i : row_choice;
      col_issue_q   <= replay_active_i ? replay_col_issue_i : col_choice;
      issue_entry_q <= issue_choice;
      ref_gnt_q     <= ref_gnt;
      wk_gnt_q      <= wk_gnt;
      init_take_q   <= init_take;
    end
  end

  // the own commands have registers of their own, so that no replay flag gates them after a flop
  row_cmd_t   own_row_cmd_q;
  col_issue_t own_col_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_row_cmd_q   <= '0;
      own_col_issue_q <= '0;
    end else begin
      own_row_cmd_q   <= replay_active_i ? '0 : row_choice;
      own_col_issue_q <= replay_active_i ? '0 : col_choice;
    end
  end

  // commands in flight, decoded; a replayed command is decoded here, off the pick path
  logic [NUM_BANKS-1:0] replay_col_bank;

  always_comb begin
    replay_col_bank = '0;
    if (col_rd_op(replay_col_issue_i.op) || col_wr_op(replay_col_issue_i.op)) begin
      replay_col_bank[replay_col_issue_i.bank[BANK_W-1:0]] = 1'b1;
    end
  end

  logic [NUM_BANKS-1:0] row_flight_bank_q;
  logic                 row_flight_act_q;
  logic                 row_flight_pc_q;
  logic                 row_flight_prea_q;
  logic [NUM_BANKS-1:0] col_flight_bank_q;
  logic                 col_flight_rd_q;
  logic                 col_flight_wr_q;
  logic                 col_flight_auto_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_flight_bank_q <= '0;
      row_flight_act_q  <= 1'b0;
      row_flight_pc_q   <= 1'b0;
      row_flight_prea_q <= 1'b0;
      col_flight_bank_q <= '0;
      col_flight_rd_q   <= 1'b0;
      col_flight_wr_q   <= 1'b0;
      col_flight_auto_q <= 1'b0;
    end else if (replay_active_i) begin
      row_flight_bank_q <= row_bank_onehot(replay_row_cmd_i.op, replay_row_cmd_i.bank[BANK_W-1:0]);
      row_flight_act_q  <= replay_row_cmd_i.op == ROW_ACT || replay_row_cmd_i.op == ROW_REFPB;
      row_flight_pc_q   <= row_channel_op(replay_row_cmd_i.op);
      row_flight_prea_q <= replay_row_cmd_i.op == ROW_PREA;
      col_flight_bank_q <= replay_col_bank;
      col_flight_rd_q   <= col_rd_op(replay_col_issue_i.op);
      col_flight_wr_q   <= col_wr_op(replay_col_issue_i.op);
      col_flight_auto_q <= col_auto_op(replay_col_issue_i.op);
    end else begin
      row_flight_bank_q <= row_choice_bank;
      row_flight_act_q  <= row_choice_act;
      row_flight_pc_q   <= row_choice_pc;
      row_flight_prea_q <= row_choice_prea;
      col_flight_bank_q <= col_choice_bank;
      col_flight_rd_q   <= col_choice_rd;
      col_flight_wr_q   <= col_choice_wr;
      col_flight_auto_q <= col_choice_auto;
    end
  end

  assign row_cmd_o         = row_cmd_q;
  assign col_issue_o       = col_issue_q;
  assign own_row_cmd_o     = own_row_cmd_q;
  assign own_col_issue_o   = own_col_issue_q;
  assign row_flight_bank_o = row_flight_bank_q;
  assign row_flight_act_o  = row_flight_act_q;
  assign row_flight_pc_o   = row_flight_pc_q;
  assign row_flight_prea_o = row_flight_prea_q;
  assign col_flight_bank_o = col_flight_bank_q;
  assign col_flight_rd_o   = col_flight_rd_q;
  assign col_flight_wr_o   = col_flight_wr_q;
  assign col_flight_auto_o = col_flight_auto_q;
  assign issue_entry_o     = issue_entry_q;
  assign ref_req_gnt_o     = ref_gnt_q;
  assign wk_req_gnt_o      = wk_gnt_q;
  assign init_cmd_ready_o  = init_take_q;

  // every command chosen, replayed ones included, is legal against the masked readiness
  row_cmd_t                row_next;
  col_issue_t              col_next;
  logic       [BANK_W-1:0] row_next_bank;
  logic       [BANK_W-1:0] col_next_bank;

  assign row_next      = replay_active_i ? replay_row_cmd_i : row_choice;
  assign col_next      = replay_active_i ? replay_col_issue_i : col_choice;
  assign row_next_bank = row_next.bank[BANK_W-1:0];
  assign col_next_bank = col_next.bank[BANK_W-1:0];

  logic unused_next;
  assign unused_next = ^{row_next, col_next};

  `BHM_ASSERT(ChosenActReady, row_next.op == ROW_ACT |-> act_ok_i[row_next_bank])
  `BHM_ASSERT(ChosenPreReady, row_next.op == ROW_PRE |-> pre_ok_i[row_next_bank])
  `BHM_ASSERT(ChosenRefpbReady, row_next.op == ROW_REFPB |-> refpb_ok_i[row_next_bank])
  `BHM_ASSERT(ChosenPreaReady, row_next.op == ROW_PREA |-> prea_ok_i)
  `BHM_ASSERT(ChosenRefReady, row_next.op == ROW_REF |-> ref_ok_i)
  `BHM_ASSERT(ChosenMrsReady, row_next.op == ROW_MRS |-> mrs_ok_i)
  `BHM_ASSERT(ChosenPdeReady, row_next.op == ROW_PDE |-> pde_ok_i)
  `BHM_ASSERT(ChosenPdxReady, row_next.op == ROW_PDX |-> pdx_ok_i)
  `BHM_ASSERT(ChosenSreReady, row_next.op == ROW_SRE |-> sre_ok_i)
  `BHM_ASSERT(ChosenSrxReady, row_next.op == ROW_SRX |-> srx_ok_i)
  `BHM_ASSERT(ChosenRdReady, col_next.op inside {COL_RD, COL_RDA} |-> rd_ok_i[col_next_bank])
  `BHM_ASSERT(ChosenWrReady, col_next.op inside {COL_WR, COL_WRA} |-> wr_ok_i[col_next_bank])
  `BHM_ASSERT(OwnChoiceQuietInReplay,
              replay_active_i |-> row_choice.op == ROW_NOP && col_choice.op == COL_NOP)

  // read and write batches; a pick is certain once any column request passes,
  // so the count does not wait for the pick
  logic col_issued;

  assign col_issued = cont_valid_q ? cont_ready && cont_run && cont_q.op != COL_NOP :
      col_enable && col_req != '0;

  logic [BATCH_W-1:0] batch_q;
  logic [BATCH_W-1:0] batch_d;
  logic               dir_write_d;
  logic               want_switch;
  logic               may_switch;

  // a drain starts at the high watermark and runs to the low one, while writes
  // taken only because no read was queued give way to the next read; a
  // direction with no row hit left hands over to one that has some, so that a
  // write held by its forwarding read cannot stall the pair
  logic               drain_q;
  logic               drain_d;
  logic               rd_only_hits;
  logic               wr_only_hits;

  assign rd_only_hits = rd_hit_any_q && !wr_hit_any_q;
  assign wr_only_hits = wr_hit_any_q && !rd_hit_any_q;

  // a batch of zero would let the direction turn every cycle before stage 1
  // offers a candidate for it, so at least one column command is taken
  logic [BATCH_W-1:0] min_batch;

  assign min_batch = (cfg_sched_i.min_batch == '0) ? BATCH_W'(1) : BATCH_W'(cfg_sched_i.min_batch);

  // while a line waits for a cache entry, a ready write-back counts as a full write queue
  logic wb_force;
  logic wr_high_reached;

  assign wb_force = cbc_stall_i && wb_ready_any_q;
  assign wr_high_reached = 32'(wr_pending_i) >= 32'(cfg_sched_i.wr_high) || wb_force;

  // Stage 1 forms its candidates and precharge wants for the direction of the previous cycle,
  // so a new direction is kept for a second cycle, in which they match it. The head is the
  // oldest entry of either direction, so at most one direction has a starving head, and that
  // direction is taken and kept until the head issues. Without both rules the direction can
  // turn in every cycle, each pick then meets the wants of the other direction, and no column
  // command issues.
  logic dir_new_q;
  logic head_starving;

  assign head_starving = rd_head_starving_q || wr_head_starving_q;

  always_comb begin
    if (head_starving) begin
      want_switch = dir_write_q != wr_head_starving_q;
      may_switch  = 1'b1;
    end else if (dir_write_q) begin
      // a forced write-back keeps the writes, as a blocked read may be the one it unblocks
      want_switch = rd_ready_any_q && !wb_force &&
          (!drain_q || 32'(wr_pending_i) <= 32'(cfg_sched_i.wr_low) || !wr_ready_any_q ||
           rd_only_hits);
      may_switch = batch_q >= min_batch || !wr_ready_any_q || rd_only_hits;
    end else begin
      want_switch = wr_ready_any_q && (wr_high_reached || !rd_ready_any_q);
      // blocked reads issue nothing, so they cannot complete a batch
      may_switch  = batch_q >= min_batch || !rd_ready_any_q || wr_only_hits || wb_force;
    end

    dir_write_d = dir_write_q;
    drain_d     = drain_q;
    batch_d     = batch_q;
    if (col_issued && batch_q != '1) batch_d = batch_q + 1'b1;
    if (want_switch && may_switch && !dir_new_q && !cont_valid_d && run) begin
      dir_write_d = !dir_write_q;
      drain_d     = !dir_write_q && (wr_high_reached || wr_head_starving_q);
      batch_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_write_q <= 1'b0;
      dir_new_q   <= 1'b0;
      drain_q     <= 1'b0;
      batch_q     <= '0;
    end else begin
      dir_write_q <= dir_write_d;
      dir_new_q   <= dir_write_d != dir_write_q;
      drain_q     <= drain_d;
      batch_q     <= batch_d;
    end
  end

  // adaptive page closing
  logic    [NUM_BANKS-1:0][  IDLE_W-1:0] idle_q;
  logic    [NUM_BANKS-1:0][  IDLE_W-1:0] idle_d;
  logic    [NUM_BANKS-1:0][  IDLE_W-1:0] limit_q;
  logic    [NUM_BANKS-1:0][  IDLE_W-1:0] limit_d;
  logic    [NUM_BANKS-1:0][ROW_BITS-1:0] closed_row_q;
  logic    [NUM_BANKS-1:0][ROW_BITS-1:0] closed_row_d;
  logic    [NUM_BANKS-1:0]               closed_valid_q;
  logic    [NUM_BANKS-1:0]               closed_valid_d;
  logic    [NUM_BANKS-1:0]               close_want_d;
  logic    [NUM_BANKS-1:0]               reopen_q;
  logic    [NUM_BANKS-1:0]               reopen_d;
  logic    [NUM_BANKS-1:0]               conflict_q;
  logic    [NUM_BANKS-1:0]               conflict_d;
  logic    [   BANK_W-1:0]               event_bank;

  // the page policy follows the commands a cycle late, off the pick path
  logic                                  col_device;
  row_op_e                               last_row_op_q;
  logic    [   BANK_W-1:0]               last_row_bank_q;
  logic                                  last_close_q;
  logic                                  last_col_device_q;
  logic                                  last_col_auto_q;
  logic    [   BANK_W-1:0]               last_col_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_op_q     <= ROW_NOP;
      last_row_bank_q   <= '0;
      last_close_q      <= 1'b0;
      last_col_device_q <= 1'b0;
      last_col_auto_q   <= 1'b0;
      last_col_bank_q   <= '0;
    end else begin
      last_row_op_q     <= row_choice.op;
      last_row_bank_q   <= row_choice.bank[BANK_W-1:0];
      last_close_q      <= close_taken;
      last_col_device_q <= col_device;
      last_col_auto_q   <= col_choice.op == COL_RDA || col_choice.op == COL_WRA;
      last_col_bank_q   <= col_choice.bank[BANK_W-1:0];
    end
  end

  // The tracker shows an ACT two cycles after its choice and the queue's hits a cycle after
  // that, so stage 1 gives the banks activated in the last two cycles no PRE candidate.
  logic              act2_q;
  logic [BANK_W-1:0] act2_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act2_q      <= 1'b0;
      act2_bank_q <= '0;
    end else begin
      act2_q      <= last_row_op_q == ROW_ACT;
      act2_bank_q <= last_row_bank_q;
    end
  end

  always_comb begin
    act_bank = '0;
    if (last_row_op_q == ROW_ACT) act_bank[last_row_bank_q] = 1'b1;
    if (act2_q) act_bank[act2_bank_q] = 1'b1;
  end

  assign col_device = col_choice.op != COL_NOP && col_choice.op != COL_FWD;
  assign event_bank = ins_event_bank_i[BANK_W-1:0];

  // the open-row table keeps a closed bank's row until its next ACT
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      idle_d[b] = idle_q[b];
      if ((last_col_device_q && 32'(last_col_bank_q) == b) ||
          (last_row_op_q == ROW_ACT && 32'(last_row_bank_q) == b) ||
          !bank_open_i[b] || bank_hits_q[b]) begin
        idle_d[b] = '0;
      end else if (idle_q[b] != '1) begin
        idle_d[b] = idle_q[b] + 1'b1;
      end
      close_want_d[b] = bank_open_i[b] && !bank_hits_q[b] && idle_q[b] >= limit_q[b];

      // a request for the row just closed doubles the limit, a conflict halves it
      reopen_d[b] = ins_event_valid_i && 32'(event_bank) == b && !ins_event_conflict_i &&
          !bank_open_i[b] && closed_valid_q[b] &&
          closed_row_q[b] == ins_event_row_i[ROW_BITS-1:0];
      conflict_d[b] = ins_event_valid_i && 32'(event_bank) == b && ins_event_conflict_i;
      limit_d[b] = limit_q[b];
      if (conflict_q[b]) limit_d[b] = limit_q[b] >> 1;
      else if (reopen_q[b]) limit_d[b] = limit_q[b] << 1;
      if (limit_d[b] < cfg_sched_i.idle_min) limit_d[b] = cfg_sched_i.idle_min;
      if (limit_d[b] > cfg_sched_i.idle_max) limit_d[b] = cfg_sched_i.idle_max;
      auto_bank_ok[b]   = limit_q[b] <= cfg_sched_i.idle_min;

      closed_row_d[b]   = closed_row_q[b];
      closed_valid_d[b] = closed_valid_q[b];
      if (last_row_op_q == ROW_PREA || last_row_op_q == ROW_REF) closed_valid_d[b] = 1'b0;
      if (last_row_op_q == ROW_ACT && 32'(last_row_bank_q) == b) closed_valid_d[b] = 1'b0;
      if (last_row_op_q == ROW_PRE && 32'(last_row_bank_q) == b) begin
        closed_valid_d[b] = last_close_q;
        closed_row_d[b]   = open_row_i[b];
      end
      if (last_col_auto_q && 32'(last_col_bank_q) == b) begin
        closed_valid_d[b] = 1'b1;
        closed_row_d[b]   = open_row_i[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q         <= '0;
      limit_q        <= '0;
      closed_row_q   <= '0;
      closed_valid_q <= '0;
      close_want_q   <= '0;
      reopen_q       <= '0;
      conflict_q     <= '0;
    end else begin
      idle_q         <= idle_d;
      limit_q        <= limit_d;
      closed_row_q   <= closed_row_d;
      closed_valid_q <= closed_valid_d;
      close_want_q   <= close_want_d;
      reopen_q       <= reopen_d;
      conflict_q     <= conflict_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_owner_q <= '0;
    else
      row_owner_q <= close_want_d | ref_pre_bank | {NUM_BANKS{ref_prea}} |
        (ref_req_urgent_i ? ref_hold_i : '0) | wk_pre_bank;
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg_sched_i.age_cap, ins_event_bank_i, ins_event_row_i,
                           ref_req_cmd_i.row, ref_req_cmd_i.par, wk_req_cmd_i};

  `BHM_ASSERT(ForwardCreditHasReadCredit, fwd_credit_ok_i |-> rd_credit_ok_i)
  `BHM_ASSERT(ColPickOneHot, $onehot0(col_pick))
  `BHM_ASSERT(PickHasOpcode, pick_any == (col_pick != '0))
  `BHM_ASSERT(NoPickNoBurst, !pick_any && !cont_valid_q |-> col_choice == '0)
  `BHM_ASSERT(IssueEntryMatches,
              col_choice.op != COL_NOP |-> issue_choice == (NUM_ENTRIES'(1) << col_choice.qidx))
  `BHM_ASSERT(IssueEntryOnlyWithCommand, col_choice.op == COL_NOP |-> issue_choice == '0)
  `BHM_ASSERT(RowPickOneHot, $onehot0(row_pick))
  `BHM_ASSERT(
      NothingButInitWhileDisabled,
      !run |-> (col_choice.op == COL_NOP || (cont_valid_q && !hold_i)) && !ref_gnt && (row_choice.op == ROW_NOP || init_take))
  `BHM_ASSERT(
      RowBankNotInColumn,
      (row_choice.op == ROW_PRE || row_choice.op == ROW_ACT || row_choice.op == ROW_REFPB) && col_device |-> row_choice.bank != col_choice.bank)
  `BHM_ASSERT(NoColumnWithPrea,
              row_choice.op == ROW_PREA || row_choice.op == ROW_REF |-> !col_device)
  `BHM_ASSERT(FirstHalfFollowed, col_choice.op != COL_NOP && !col_choice.last |=> cont_valid_q)
  `BHM_ASSERT(
      OnlyLaterBurstsInFlight,
      cont_valid_q && col_choice.op != COL_NOP |-> col_choice.qidx == cont_q.qidx && !col_choice.first)
  `BHM_ASSERT(CheckBurstLeads, col_choice.op != COL_NOP && col_choice.check |-> col_choice.first)
  `BHM_ASSERT(
      CheckBurstColumn,
      col_choice.op != COL_NOP && col_choice.check |-> col_choice.col[COL_W-1:3] == 3'b111 && col_choice.col[2:0] != 3'b111)
  `BHM_ASSERT(FillBeforeData,
              col_choice.op == COL_RD && col_choice.check |=> cont_valid_q && cont_more_q)
  `BHM_ASSERT(
      WriteBackAlone,
      col_choice.op inside {COL_WR, COL_WRA} && col_choice.check |-> col_choice.op == COL_WR && col_choice.last)
  `BHM_ASSERT(LaterBurstsOneBank, cont_more_q |-> cont_valid_q && cont_next_q.bank == cont_q.bank)
  `BHM_ASSERT(BlockedNotPicked, (col_pick & blocked) == '0)
  `BHM_ASSERT(GrantOnlyRequested, ref_gnt |-> ref_req_valid_i)
  `BHM_ASSERT(WeakGrantOnlyRequested, wk_gnt |-> wk_req_valid_i)
  `BHM_ASSERT(OneRowGrant, !(wk_gnt && ref_gnt))
  `BHM_ASSERT(WeakPreShownBefore, wk_gnt && wk_req_cmd_i.op == ROW_PRE |-> $past(wk_req_valid_i)
                                  && $past(wk_req_cmd_i.op) == ROW_PRE && $past(wk_req_cmd_i.bank)
                                  == wk_req_cmd_i.bank)
  `BHM_ASSERT(
      WeakPreNotInColumn,
      wk_gnt && wk_req_cmd_i.op == ROW_PRE |-> !col_device || col_choice.bank != wk_req_cmd_i.bank)
  `BHM_ASSERT(WeakActClosedBank, wk_gnt && wk_act |-> !bank_open_i[wk_bank])
  `BHM_ASSERT(WeakIdleOnlyAct, wk_gnt && !wk_req_urgent_i && !wk_req_high_i |-> wk_act)
  `BHM_ASSERT(RowCmdParityZero, row_choice.par == 1'b0)
  `BHM_ASSERT(DirectionKeptTwoCycles, dir_write_q != $past(dir_write_q)
                                      |-> dir_write_d == dir_write_q)
  `BHM_ASSERT(StarvingHeadOneDirection, !(rd_head_starving_q && wr_head_starving_q))
  `BHM_ASSERT(StarvingHeadKeepsDirection,
              head_starving && dir_write_q == wr_head_starving_q |-> dir_write_d == dir_write_q)
  `BHM_ASSERT(StarvingHeadTakesDirection,
              head_starving && dir_write_q != wr_head_starving_q && dir_write_q == $past
              (dir_write_q) && run && !cont_valid_d |=> dir_write_q == $past(wr_head_starving_q))
  `BHM_ASSERT(ReadyColumnIssues, col_enable && col_req != '0 |-> col_choice.op != COL_NOP)
  `BHM_COVER(DirectionSwitch, dir_write_q != dir_write_d)
  `BHM_COVER(StarvingHeadTurn, head_starving && dir_write_q != dir_write_d)
  `BHM_COVER(FillPick, col_choice.op == COL_RD && col_choice.check)
  `BHM_COVER(WriteBackPick, col_choice.op == COL_WR && col_choice.check)
  `BHM_COVER(WriteBackForced, wb_force && want_switch && !dir_write_q)
  `BHM_COVER(StarvingRow, starving_ready && run)
  `BHM_COVER(IdleClose, close_taken)
  `BHM_COVER(WeakUrgentGrant, wk_gnt && wk_req_urgent_i)
  `BHM_COVER(WeakPreGrant, wk_gnt && wk_req_cmd_i.op == ROW_PRE)

endmodule
