// the scheduler's register of the commands in flight, decoded for the tracker
module flight_register
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16
) (
    input logic     clk_i,
    input logic     rst_ni,
    input row_cmd_t row_cmd_i,
    input col_cmd_t col_cmd_i,

    output logic [NUM_BANKS-1:0] row_bank_o,
    output logic                 row_act_o,
    output logic                 row_pc_o,
    output logic                 row_prea_o,
    output logic [NUM_BANKS-1:0] col_bank_o,
    output logic                 col_rd_o,
    output logic                 col_wr_o,
    output logic                 col_auto_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);

  logic [NUM_BANKS-1:0] row_bank;
  logic [NUM_BANKS-1:0] col_bank;
  logic                 col_rd;
  logic                 col_wr;

  assign col_rd = col_cmd_i.op inside {COL_RD, COL_RDA};
  assign col_wr = col_cmd_i.op inside {COL_WR, COL_WRA};

  always_comb begin
    row_bank = '0;
    col_bank = '0;
    if (row_cmd_i.op inside {ROW_ACT, ROW_PRE, ROW_REFPB})
      row_bank[row_cmd_i.bank[BANK_W-1:0]] = 1'b1;
    if (col_rd || col_wr) col_bank[col_cmd_i.bank[BANK_W-1:0]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_bank_o <= '0;
      row_act_o  <= 1'b0;
      row_pc_o   <= 1'b0;
      row_prea_o <= 1'b0;
      col_bank_o <= '0;
      col_rd_o   <= 1'b0;
      col_wr_o   <= 1'b0;
      col_auto_o <= 1'b0;
    end else begin
      row_bank_o <= row_bank;
      row_act_o <= row_cmd_i.op inside {ROW_ACT, ROW_REFPB};
      row_pc_o   <= row_cmd_i.op inside {ROW_PREA, ROW_REF, ROW_MRS, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX};
      row_prea_o <= row_cmd_i.op == ROW_PREA;
      col_bank_o <= col_bank;
      col_rd_o <= col_rd;
      col_wr_o <= col_wr;
      col_auto_o <= col_cmd_i.op inside {COL_RDA, COL_WRA};
    end
  end

endmodule
