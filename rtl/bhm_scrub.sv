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

  typedef enum logic [1:0] {
    SCRUB_IDLE  = 2'd0,
    SCRUB_ALLOC = 2'd1,
    SCRUB_OFFER = 2'd2
  } scrub_state_e;

  scrub_state_e state_q;
  scrub_state_e state_d;

  // walk position
  logic [PC_W-1:0] pc_q;
  logic [PC_W-1:0] pc_d;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_d;
  logic [BANK_W-1:0] bank_q;
  logic [BANK_W-1:0] bank_d;
  logic [ROW_BITS-1:0] row_q;
  logic [ROW_BITS-1:0] row_d;

  logic [WDB_IDX_W-1:0] wdb_idx_q;
  logic [WDB_IDX_W-1:0] wdb_idx_d;
  logic [TIME_W-1:0] elapsed_q;
  logic [TIME_W-1:0] elapsed_d;
  logic [NUM_PC-1:0] valid_q;
  logic [NUM_PC-1:0] valid_d;
  logic [31:0] count_q;
  logic [31:0] count_d;
  logic [31:0] fixed_q;
  logic [31:0] fixed_d;

  logic taken;
  logic start;
  logic short_interval;
  logic [TIME_W-1:0] gap;

  // The request flop rises two cycles before the offer, so an entry can be taken exactly one
  // interval after the previous one, and intervals below 2 act as 2. The elapsed count
  // saturates and starts saturated, so the first entry is asked for at once.
  assign short_interval = (cfg_i.interval[TIME_W-1:2] == '0) && (cfg_i.interval[1:0] != 2'd3);
  assign gap = (cfg_i.interval[TIME_W-1:2] == '0) ? '0 : cfg_i.interval - TIME_W'(3);
  assign taken = |(valid_q & ins_ready_i);
  assign start = cfg_i.enable && run_i;
  assign elapsed_d = taken ? '0 : ((elapsed_q == '1) ? elapsed_q : elapsed_q + 1'b1);

  always_comb begin
    state_d = state_q;
    pc_d = pc_q;
    slot_d = slot_q;
    bank_d = bank_q;
    row_d = row_q;
    wdb_idx_d = wdb_idx_q;
    valid_d = valid_q;

    unique case (state_q)
      SCRUB_IDLE: begin
        if (start && (elapsed_q >= gap)) state_d = SCRUB_ALLOC;
      end
      SCRUB_ALLOC: begin
        if (alloc_gnt_i) begin
          state_d   = SCRUB_OFFER;
          wdb_idx_d = alloc_idx_i;
          valid_d   = NUM_PC'(1) << pc_q;
        end
      end
      SCRUB_OFFER: begin
        if (taken) begin
          state_d = (start && short_interval) ? SCRUB_ALLOC : SCRUB_IDLE;
          valid_d = '0;

          // next position: channel, then slot, bank and row
          pc_d = pc_q + 1'b1;
          if (pc_q == PC_W'(NUM_PC - 1)) begin
            slot_d = (slot_q == LastSlot) ? '0 : slot_q + 1'b1;
            if (slot_q == LastSlot) begin
              bank_d = (bank_q == LastBank) ? '0 : bank_q + 1'b1;
              if (bank_q == LastBank) row_d = row_q + 1'b1;
            end
          end
        end
      end
      default: state_d = SCRUB_IDLE;
    endcase
  end

  // statistics
  always_comb begin
    count_d = count_q + 32'(taken);
    fixed_d = fixed_q;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) fixed_d = fixed_d + 32'(fixed_i[pc]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SCRUB_IDLE;
      pc_q <= '0;
      slot_q <= '0;
      bank_q <= '0;
      row_q <= '0;
      wdb_idx_q <= '0;
      elapsed_q <= '1;
      valid_q <= '0;
      count_q <= '0;
      fixed_q <= '0;
    end else begin
      state_q <= state_d;
      pc_q <= pc_d;
      slot_q <= slot_d;
      bank_q <= bank_d;
      row_q <= row_d;
      wdb_idx_q <= wdb_idx_d;
      elapsed_q <= elapsed_d;
      valid_q <= valid_d;
      count_q <= count_d;
      fixed_q <= fixed_d;
    end
  end

  assign alloc_req_o = (state_q == SCRUB_ALLOC);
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
  `BHM_ASSERT(GrantOnlyAsked, alloc_gnt_i |-> alloc_req_o)

  // walk invariants
  `BHM_ASSERT(SlotInRange, slot_q <= LastSlot)
  `BHM_ASSERT(CountFollowsTakes, count_q == $past(count_q) + 32'($past(taken)))

  `BHM_COVER(AllocWaits, alloc_req_o && !alloc_gnt_i)
  `BHM_COVER(OfferWaits, ins_valid_o != '0 && !taken)
  `BHM_COVER(RowWraps,
             taken && pc_q == PC_W'(NUM_PC - 1) && slot_q == LastSlot && bank_q == LastBank)
  `BHM_COVER(BothFixed, fixed_i == '1)

endmodule
