`include "bhm_assert.svh"

module bhm_addr_map
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS = 14,
    localparam int unsigned BANK_W = $clog2(NUM_BANKS)
) (
    input  cfg_map_t                   cfg_map_i,
    input  logic     [LINE_ADDR_W-1:0] line_addr_i,
    output logic                       pc_o,
    output logic     [ MAX_BANK_W-1:0] bank_o,
    output logic     [  MAX_ROW_W-1:0] row_o,
    output logic     [     SLOT_W-1:0] slot_o,
    output logic                       hole_o,
    output logic                       out_of_range_o
);

  localparam int unsigned HOLE_SLOT_BITS = 3;

  `BHM_ASSERT_INIT(NumBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)
  `BHM_ASSERT_INIT(RowBitsLegal, ROW_BITS >= 13 && ROW_BITS <= MAX_ROW_W)
  `BHM_ASSERT_INIT(HoleSlotsMatch, DATA_SLOTS == (2 ** SLOT_W) * 7 / 8)

  // a select of LINE_ADDR_W or more reads zero
  function automatic logic pick(logic [LINE_ADDR_W-1:0] addr, logic [MAP_SEL_W-1:0] sel);
    return (sel < MAP_SEL_W'(LINE_ADDR_W)) ? addr[sel] : 1'b0;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] used_bit(logic [MAP_SEL_W-1:0] sel);
    return (sel < MAP_SEL_W'(LINE_ADDR_W)) ? (LINE_ADDR_W'(1) << sel) : '0;
  endfunction

  logic [ MAX_BANK_W-1:0] bank_raw;
  logic [LINE_ADDR_W-1:0] used_mask;

  // field extraction
  always_comb begin
    pc_o     = pick(line_addr_i, cfg_map_i.pc_sel);
    bank_raw = '0;
    row_o    = '0;
    slot_o   = '0;
    for (int unsigned i = 0; i < BANK_W; i++) begin
      bank_raw[i] = pick(line_addr_i, cfg_map_i.bank_sel[i]);
    end
    for (int unsigned j = 0; j < ROW_BITS; j++) begin
      row_o[j] = pick(line_addr_i, cfg_map_i.row_sel[j]);
    end
    for (int unsigned k = 0; k < SLOT_W; k++) begin
      slot_o[k] = pick(line_addr_i, cfg_map_i.slot_sel[k]);
    end
  end

  // bank hashing
  always_comb begin
    bank_o = '0;
    for (int unsigned i = 0; i < BANK_W; i++) begin
      bank_o[i] = bank_raw[i] ^ (^(row_o & cfg_map_i.bank_xor[i]));
    end
  end

  // holes and unmapped address bits
  always_comb begin
    used_mask = used_bit(cfg_map_i.pc_sel);
    for (int unsigned i = 0; i < BANK_W; i++) begin
      used_mask |= used_bit(cfg_map_i.bank_sel[i]);
    end
    for (int unsigned j = 0; j < ROW_BITS; j++) begin
      used_mask |= used_bit(cfg_map_i.row_sel[j]);
    end
    for (int unsigned k = 0; k < SLOT_W; k++) begin
      used_mask |= used_bit(cfg_map_i.slot_sel[k]);
    end
  end

  assign hole_o         = &slot_o[SLOT_W-1-:HOLE_SLOT_BITS];
  assign out_of_range_o = |(line_addr_i & ~used_mask);

endmodule
