`include "bhm_assert.svh"

module bhm_regs_map
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
) (
    input logic clk_i,
    input logic rst_ni,

    // decoded access from the register block
    input  logic     [APB_ADDR_W-1:0] addr_i,
    input  logic     [APB_ADDR_W-1:0] write_addr_i,
    input  logic                      write_i,
    input  logic     [          31:0] wdata_i,
    output logic                      hit_o,
    output logic     [          31:0] rdata_o,
    output cfg_map_t                  cfg_map_o
);

  typedef logic [APB_ADDR_W-1:0] addr_t;

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned WordShift = 2;
  localparam int unsigned SelsPerWord = 4;
  localparam int unsigned RowGroupW = $clog2(MAX_ROW_W / SelsPerWord);

  localparam addr_t RegMapPc = 12'h080;
  localparam addr_t RegMapBank0 = 12'h084;
  localparam addr_t RegMapBank1 = 12'h088;
  localparam addr_t RegMapRow0 = 12'h090;
  localparam addr_t RegMapRow1 = 12'h094;
  localparam addr_t RegMapRow2 = 12'h098;
  localparam addr_t RegMapRow3 = 12'h09C;
  localparam addr_t RegMapSlot0 = 12'h0A0;
  localparam addr_t RegMapSlot1 = 12'h0A4;
  localparam addr_t RegMapXor0 = 12'h0A8;
  localparam addr_t RegMapXor1 = 12'h0AC;
  localparam addr_t RegMapXor2 = 12'h0B0;

  // fields that the instance uses, the rest of the map reads zero
  function automatic cfg_map_t map_used_mask();
    cfg_map_t mask;
    mask = '0;
    mask.pc_sel = '1;
    mask.slot_sel = '1;
    for (int unsigned i = 0; i < MAX_BANK_W; i++) begin
      if (i < BANK_W) begin
        mask.bank_sel[i] = '1;
        mask.bank_xor[i] = MAX_ROW_W'((32'd1 << ROW_BITS) - 1);
      end
    end
    for (int unsigned j = 0; j < MAX_ROW_W; j++) begin
      if (j < ROW_BITS) mask.row_sel[j] = '1;
    end
    return mask;
  endfunction

  localparam cfg_map_t MapUsed = map_used_mask();

  cfg_map_t map_q;
  cfg_map_t map_d;
  logic [RowGroupW-1:0] row_group;
  logic [RowGroupW-1:0] write_row_group;

  assign row_group = addr_i[WordShift+:RowGroupW];
  assign write_row_group = write_addr_i[WordShift+:RowGroupW];

  // read mux
  always_comb begin
    rdata_o = '0;
    hit_o   = 1'b1;
    unique case (addr_i)
      RegMapPc: rdata_o[MAP_SEL_W-1:0] = map_q.pc_sel;
      RegMapBank0: begin
        for (int unsigned i = 0; i < SelsPerWord; i++) rdata_o[8*i+:MAP_SEL_W] = map_q.bank_sel[i];
      end
      RegMapBank1: rdata_o[MAP_SEL_W-1:0] = map_q.bank_sel[4];
      RegMapRow0, RegMapRow1, RegMapRow2, RegMapRow3: begin
        for (int unsigned i = 0; i < SelsPerWord; i++) begin
          rdata_o[8*i+:MAP_SEL_W] = map_q.row_sel[{row_group, 2'(i)}];
        end
      end
      RegMapSlot0: begin
        for (int unsigned i = 0; i < SelsPerWord; i++) rdata_o[8*i+:MAP_SEL_W] = map_q.slot_sel[i];
      end
      RegMapSlot1: rdata_o[MAP_SEL_W-1:0] = map_q.slot_sel[4];
      RegMapXor0: rdata_o = {map_q.bank_xor[1], map_q.bank_xor[0]};
      RegMapXor1: rdata_o = {map_q.bank_xor[3], map_q.bank_xor[2]};
      RegMapXor2: rdata_o[MAX_ROW_W-1:0] = map_q.bank_xor[4];
      default: hit_o = 1'b0;
    endcase
  end

  // register writes
  always_comb begin
    map_d = map_q;
    if (write_i) begin
      unique case (write_addr_i)
        RegMapPc: map_d.pc_sel = wdata_i[MAP_SEL_W-1:0];
        RegMapBank0: begin
          for (int unsigned i = 0; i < SelsPerWord; i++)
          map_d.bank_sel[i] = wdata_i[8*i+:MAP_SEL_W];
        end
        RegMapBank1: map_d.bank_sel[4] = wdata_i[MAP_SEL_W-1:0];
        RegMapRow0, RegMapRow1, RegMapRow2, RegMapRow3: begin
          for (int unsigned i = 0; i < SelsPerWord; i++) begin
            map_d.row_sel[{write_row_group, 2'(i)}] = wdata_i[8*i+:MAP_SEL_W];
          end
        end
        RegMapSlot0: begin
          for (int unsigned i = 0; i < SelsPerWord; i++)
          map_d.slot_sel[i] = wdata_i[8*i+:MAP_SEL_W];
        end
        RegMapSlot1: map_d.slot_sel[4] = wdata_i[MAP_SEL_W-1:0];
        RegMapXor0: {map_d.bank_xor[1], map_d.bank_xor[0]} = wdata_i;
        RegMapXor1: {map_d.bank_xor[3], map_d.bank_xor[2]} = wdata_i;
        RegMapXor2: map_d.bank_xor[4] = wdata_i[MAX_ROW_W-1:0];
        default: ;
      endcase
    end
    map_d = map_d & MapUsed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) map_q <= map_default(BANK_W, ROW_BITS);
    else map_q <= map_d;
  end

  assign cfg_map_o = map_q;

  // the row selects are decoded by slicing the address
  `BHM_ASSERT_INIT(RowBlockAligned, int'(RegMapRow0) % (SelsPerWord * 4) == 0)

  `BHM_ASSERT_KNOWN(WriteKnown, write_i)
  `BHM_ASSERT(MapUnusedZero, (map_q & ~MapUsed) == '0)

endmodule
