`include "bhm_assert.svh"

module bhm_txq_check
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS   = 16,
    parameter  int unsigned ROW_BITS    = 14,
    parameter  int unsigned QUEUE_DEPTH = 64,
    localparam int unsigned NUM_ENTRIES = QUEUE_DEPTH + INT_ENTRIES,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned ENTRY_W     = $clog2(NUM_ENTRIES),
    localparam int unsigned AGE_W       = 12
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input cfg_sched_t                                    cfg_sched_i,
    input line_req_t                                     ins_req_i,
    input int_req_t                                      int_req_i,
    input col_issue_t                                    col_issue_i,
    input logic       [NUM_ENTRIES-1:0]                  issue_entry_i,
    input logic                                          rd_done_valid_i,
    input logic       [     QIDX_W-1:0]                  rd_done_qidx_i,
    input rd_result_e                                    rd_done_result_i,
    input logic       [NUM_ENTRIES-1:0]                  valid_o,
    input txq_entry_t [NUM_ENTRIES-1:0]                  entries_o,
    input logic       [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_o,
    input logic                                          ins_fire_o,
    input logic       [     QIDX_W-1:0]                  ins_slot_o,
    input logic                                          int_fire_o,
    input logic       [     QIDX_W-1:0]                  int_slot_o,

    // follow the next inserted entry when none is followed
    input logic track_i
);

  typedef struct packed {
    logic [BANK_W-1:0]   bank;
    logic [ROW_BITS-1:0] row;
    logic [SLOT_W-1:0]   slot;
  } line_t;

  // line of each entry and of the insert
  line_t [NUM_ENTRIES-1:0] entry_line;
  line_t                   ins_line;
  logic                    ins_scrub;
  logic                    ins_any;
  logic  [    ENTRY_W-1:0] ins_idx;
  logic                    ins_ordered;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      entry_line[i].bank = entries_o[i].bank[BANK_W-1:0];
      entry_line[i].row  = entries_o[i].row[ROW_BITS-1:0];
      entry_line[i].slot = entries_o[i].slot;
    end
  end

  assign ins_scrub = int_fire_o && int_req_i.etype == ENTRY_SCRUB;
  assign ins_any = ins_fire_o || int_fire_o;
  assign ins_idx = ins_fire_o ? ins_slot_o[ENTRY_W-1:0] : int_slot_o[ENTRY_W-1:0];
  assign ins_ordered = ins_fire_o || ins_scrub;

  always_comb begin
    ins_line = '0;
    if (ins_fire_o) begin
      ins_line.bank = ins_req_i.bank[BANK_W-1:0];
      ins_line.row  = ins_req_i.row[ROW_BITS-1:0];
      ins_line.slot = ins_req_i.slot;
    end else begin
      ins_line.bank = int_req_i.bank[BANK_W-1:0];
      ins_line.row  = int_req_i.row[ROW_BITS-1:0];
      ins_line.slot = int_req_i.slot;
    end
  end

  // live entries of the inserted line, and its youngest write that has a burst left
  logic [NUM_ENTRIES-1:0] same_line;
  logic [NUM_ENTRIES-1:0] line_writes;
  logic [NUM_ENTRIES-1:0] youngest_write;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      same_line[i] = valid_o[i] && entries_o[i].etype != ENTRY_CHECK_WB &&
          entry_line[i] == ins_line;
      line_writes[i] = same_line[i] && entries_o[i].etype != ENTRY_READ &&
          !(entries_o[i].write && entries_o[i].phase == BURST_DONE);
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      youngest_write[i] = line_writes[i];
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && line_writes[j] && !older_o[j][i]) youngest_write[i] = 1'b0;
      end
    end
  end

  // followed entry
  logic                         following_q;
  logic       [    ENTRY_W-1:0] idx_q;
  line_t                        line_q;
  logic       [NUM_ENTRIES-1:0] ahead_q;
  logic       [NUM_ENTRIES-1:0] ahead;
  logic                         src_valid_q;
  logic       [    ENTRY_W-1:0] src_idx_q;
  logic                         src_full_q;
  logic                         src_idle_q;
  logic                         src_issued_q;
  logic       [  WDB_IDX_W-1:0] src_wdb_q;
  logic                         fwd_done_q;
  logic                         complete_q;
  logic                         leave_due_q;
  logic       [      AGE_W-1:0] age_q;
  logic                         starve_due_q;

  txq_entry_t                   entry;
  logic                         present;
  logic                         issued;
  logic                         write_done;
  logic                         read_done;
  logic                         forwarded;
  logic       [    ENTRY_W-1:0] src_pick;

  assign entry = entries_o[idx_q];
  assign present = following_q && valid_o[idx_q];
  assign issued = following_q && issue_entry_i[idx_q];
  assign ahead = ahead_q & valid_o;
  assign write_done = issued && col_issue_i.last &&
      (col_issue_i.op == COL_WR || col_issue_i.op == COL_WRA);
  assign read_done = following_q && rd_done_valid_i && rd_done_qidx_i[ENTRY_W-1:0] == idx_q &&
      rd_done_result_i == RD_FINAL;
  assign forwarded = present && entry.etype == ENTRY_READ && entry.fwd;

  always_comb begin
    src_pick = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (youngest_write[i]) src_pick = ENTRY_W'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      following_q  <= 1'b0;
      idx_q        <= '0;
      line_q       <= '0;
      ahead_q      <= '0;
      src_valid_q  <= 1'b0;
      src_idx_q    <= '0;
      src_full_q   <= 1'b0;
      src_idle_q   <= 1'b0;
      src_issued_q <= 1'b0;
      src_wdb_q    <= '0;
      fwd_done_q   <= 1'b0;
      complete_q   <= 1'b0;
      leave_due_q  <= 1'b0;
      age_q        <= '0;
      starve_due_q <= 1'b0;
    end else if (!following_q) begin
      if (track_i && ins_any) begin
        following_q  <= 1'b1;
        idx_q        <= ins_idx;
        line_q       <= ins_line;
        ahead_q      <= ins_ordered ? same_line : '0;
        src_valid_q  <= ins_ordered && line_writes != '0;
        src_idx_q    <= src_pick;
        src_full_q   <= entries_o[src_pick].full;
        src_idle_q   <= entries_o[src_pick].phase == BURST_DATA0;
        src_issued_q <= issue_entry_i[src_pick];
        src_wdb_q    <= entries_o[src_pick].wdb_idx;
        fwd_done_q   <= 1'b0;
        complete_q   <= 1'b0;
        leave_due_q  <= 1'b0;
        age_q        <= '0;
        starve_due_q <= 1'b0;
      end
    end else if (!valid_o[idx_q]) begin
      following_q <= 1'b0;
    end else begin
      ahead_q <= ahead;
      if (issued && col_issue_i.op == COL_FWD && col_issue_i.last) fwd_done_q <= 1'b1;
      if (write_done || read_done) complete_q <= 1'b1;
      leave_due_q  <= complete_q && (entry.write || ahead == '0);
      starve_due_q <= age_q >= cfg_sched_i.age_cap;
      if (age_q != '1) age_q <= age_q + 1'b1;
    end
  end

  // A later entry of a line issues only after every earlier entry of the line has left,
  // unless it is a read forwarded from the write buffer.
  `BHM_ASSERT(TxqLineOrder, !issued || ahead == '0 || (col_issue_i.op == COL_FWD && entry.fwd))

  // every accepted entry takes a free entry and leaves once, after its last write burst
  // or its final read result, and no later than the cycle after it could retire
  `BHM_ASSERT(TxqInsertFree, !(ins_fire_o && valid_o[ins_slot_o[ENTRY_W-1:0]]))
  `BHM_ASSERT(TxqInternalFree, !(int_fire_o && valid_o[int_slot_o[ENTRY_W-1:0]]))
  `BHM_ASSERT(TxqInsertDistinct, !(ins_fire_o && int_fire_o && ins_slot_o == int_slot_o))
  `BHM_ASSERT(TxqEntryKept, !present || entry_line[idx_q] == line_q)
  `BHM_ASSERT(TxqLeaveDone, !following_q || valid_o[idx_q] || complete_q)
  `BHM_ASSERT(TxqLeaveInTime, !present || !leave_due_q)

  // a forwarded read takes the youngest earlier write of its line, which is full and has
  // issued no burst, and that write waits for the last forwarded burst
  `BHM_ASSERT(TxqForwardSource,
              !forwarded || (src_valid_q && src_full_q && src_idle_q && !src_issued_q))
  `BHM_ASSERT(TxqForwardData, !forwarded || entry.wdb_idx == src_wdb_q)
  `BHM_ASSERT(TxqForwardFirst, !(forwarded && !fwd_done_q && issue_entry_i[src_idx_q]))

  // an entry is marked starving from the cycle after its age reaches the cap, and not before
  `BHM_ASSERT(TxqStarving, !present || !starve_due_q || entry.starving)
  `BHM_ASSERT(TxqStarvingLate, !present || starve_due_q || !entry.starving)

  logic unused;
  assign unused = ^{ins_req_i, int_req_i};

endmodule
