`include "bhm_assert.svh"

module bhm_scrub
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input cfg_scrub_t cfg_i,
    input logic       run_i,

    // write-buffer slot
    output logic                 alloc_req_o,
    input  logic                 alloc_gnt_i,
    input  logic [WDB_IDX_W-1:0] alloc_idx_i,

    // internal insert port of each pseudo channel
    output logic     [NUM_PC-1:0] ins_valid_o,
    output int_req_t              ins_req_o,
    input  logic     [NUM_PC-1:0] ins_ready_i,

    input logic [NUM_PC-1:0] fixed_i,

    output logic [31:0] count_o,
    output logic [31:0] fixed_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned PC_W = $clog2(NUM_PC);
  localparam int unsigned TIME_W = 32;
  localparam logic [SLOT_W-1:0] LastSlot = SLOT_W'(DATA_SLOTS - 1);
  localparam logic [BANK_W-1:0] LastBank = BANK_W'(NUM_BANKS - 1);
  localparam logic [PC_W-1:0] LastPc = PC_W'(NUM_PC - 1);

  // walk position, the entry on offer is at this position
  logic [PC_W-1:0] pc_q;
  logic [PC_W-1:0] pc_d;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_d;
  logic [BANK_W-1:0] bank_q;
  logic [BANK_W-1:0] bank_d;
  logic [ROW_BITS-1:0] row_q;
  logic [ROW_BITS-1:0] row_d;

  // slot request, granted slot and offer
  logic ask_q;
  logic ask_d;
  logic held_q;
  logic held_d;
  logic [WDB_IDX_W-1:0] held_idx_q;
  logic [NUM_PC-1:0] valid_q;
  logic [NUM_PC-1:0] valid_d;
  logic [WDB_IDX_W-1:0] wdb_idx_q;

  logic [TIME_W-1:0] elapsed_q;
  logic [TIME_W-1:0] elapsed_d;
  logic [31:0] count_q;
  logic [31:0] count_d;
  logic [31:0] fixed_q;
  logic [31:0] fixed_d;

  logic start;
  logic taken;
  logic grant;
  logic load;
  logic [WDB_IDX_W-1:0] load_idx;
  logic interval_one;
  logic interval_two;
  logic [TIME_W-1:0] load_gap;
  logic [TIME_W-1:0] ask_gap;
  logic due;
  logic soon;

  assign start = cfg_i.enable && run_i;
  assign taken = |(valid_q & ins_ready_i);
  assign grant = ask_q && alloc_gnt_i;

  // The elapsed count is 0 in the cycle after a take and saturates, starting saturated so the
  // first entry is asked for at once. It stands still while the walker is held, so a hold
  // delays the next entry by its length. An entry is loaded for the next cycle once that cycle
  // is a whole interval of running cycles after the previous take. The compares use the count
  // before its update, which keeps the ready inputs off the carry chains.
  assign interval_one = (cfg_i.interval[TIME_W-1:1] == '0);
  assign interval_two = interval_one || (cfg_i.interval == TIME_W'(2));
  assign load_gap = interval_two ? '0 : cfg_i.interval - TIME_W'(2);
  assign ask_gap = (cfg_i.interval[TIME_W-1:2] == '0) ? '0 : cfg_i.interval - TIME_W'(3);
  assign elapsed_d = taken ? '0 : ((elapsed_q == '1 || !run_i) ? elapsed_q : elapsed_q + 1'b1);

  assign due = taken ? interval_one : (elapsed_q >= load_gap);
  assign load = run_i && (valid_q == '0 || taken) && (held_q || grant) && due;
  assign load_idx = held_q ? held_idx_q : alloc_idx_i;

  // A slot is asked for so that it is granted in the cycle its entry can be loaded. Only an
  // interval of 1 asks while an entry is on offer, which holds at most one spare slot.
  assign valid_d = load ? (NUM_PC'(1) << pc_d) : (taken ? '0 : valid_q);
  assign held_d = (held_q || grant) && !load;
  always_comb begin
    if (valid_d != '0) soon = interval_one;
    else if (taken) soon = interval_two;
    else soon = (elapsed_q >= ask_gap);
  end
  assign ask_d = (ask_q && !alloc_gnt_i) || (start && !held_d && soon);

  // next position: channel, then slot, bank and row
  always_comb begin
    pc_d   = pc_q;
    slot_d = slot_q;
    bank_d = bank_q;
    row_d  = row_q;
    if (taken) begin
      pc_d = (pc_q == LastPc) ? '0 : pc_q + 1'b1;
      if (pc_q == LastPc) begin
        slot_d = (slot_q == LastSlot) ? '0 : slot_q + 1'b1;
        if (slot_q == LastSlot) begin
          bank_d = (bank_q == LastBank) ? '0 : bank_q + 1'b1;
          if (bank_q == LastBank) row_d = row_q + 1'b1;
        end
      end
    end
  end

  // statistics
  always_comb begin
    count_d = count_q + 32'(taken);
    fixed_d = fixed_q;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) fixed_d = fixed_d + 32'(fixed_i[pc]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
      slot_q <= '0;
      bank_q <= '0;
      row_q <= '0;
      ask_q <= 1'b0;
      held_q <= 1'b0;
      held_idx_q <= '0;
      valid_q <= '0;
      wdb_idx_q <= '0;
      elapsed_q <= '1;
      count_q <= '0;
      fixed_q <= '0;
    end else begin
      pc_q   <= pc_d;
      slot_q <= slot_d;
      bank_q <= bank_d;
      row_q  <= row_d;
      ask_q  <= ask_d;
      held_q <= held_d;
      if (grant && !load) held_idx_q <= alloc_idx_i;
      valid_q <= valid_d;
      if (load) wdb_idx_q <= load_idx;
      elapsed_q <= elapsed_d;
      count_q   <= count_d;
      fixed_q   <= fixed_d;
    end
  end

  assign alloc_req_o = ask_q;
  assign ins_valid_o = valid_q;

  always_comb begin
    ins_req_o = '0;
    ins_req_o.etype = ENTRY_SCRUB;
    ins_req_o.bank = MAX_BANK_W'(bank_q);
    ins_req_o.row = MAX_ROW_W'(row_q);
    ins_req_o.slot = slot_q;
    ins_req_o.wdb_idx = wdb_idx_q;
  end

  assign count_o = count_q;
  assign fixed_o = fixed_q;

  `BHM_ASSERT_INIT(BanksPowerOfTwo, NUM_BANKS == (1 << BANK_W))
  `BHM_ASSERT_INIT(RowBitsFit, ROW_BITS <= MAX_ROW_W)

  // handshakes
  `BHM_ASSERT_KNOWN(GrantKnown, alloc_req_o ? alloc_gnt_i : 1'b0)
  `BHM_ASSERT_KNOWN(ReadyKnown, ins_valid_o != '0 ? ins_ready_i : '0)
  `BHM_ASSERT(AllocHeld, alloc_req_o && !alloc_gnt_i |=> alloc_req_o)
  `BHM_ASSERT(OfferHeld, ins_valid_o != '0 && !taken |=> $stable(ins_valid_o) && $stable(ins_req_o))
  `BHM_ASSERT(OfferOneChannel, $onehot0(ins_valid_o))
  `BHM_ASSERT(OfferOwnChannel, ins_valid_o != '0 |-> ins_valid_o[pc_q])
  `BHM_ASSERT(NoAskWhileHeld, alloc_req_o |-> !held_q)
  `BHM_ASSERT(NoLoadWhilePaused, !run_i |-> !load)
  `BHM_ASSERT(ElapsedStandsWhilePaused, !run_i && !taken |=> $stable(elapsed_q))

  // walk invariants
  `BHM_ASSERT(SlotInRange, slot_q <= LastSlot)
  `BHM_ASSERT(CountFollowsTakes, count_q == $past(count_q) + 32'($past(taken)))

  `BHM_COVER(AllocWaits, alloc_req_o && !alloc_gnt_i)
  `BHM_COVER(OfferWaits, ins_valid_o != '0 && !taken)
  `BHM_COVER(LoadAtTake, load && taken)
  `BHM_COVER(SlotHeld, held_q && !run_i)
  `BHM_COVER(RowWraps, taken && pc_q == LastPc && slot_q == LastSlot && bank_q == LastBank)
  `BHM_COVER(BothFixed, fixed_i == '1)

endmodule
