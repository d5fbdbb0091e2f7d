`include "bhm_assert.svh"

module fv_timing
  import bhm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS = 8,
    parameter  int unsigned ROW_BITS  = 13,
    parameter  int unsigned SINCE_W   = 4,
    localparam int unsigned BANK_W    = $clog2(NUM_BANKS)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     dev_busy_i,
    input row_cmd_t row_cmd_i,
    input col_cmd_t col_cmd_i
);

  logic [NUM_BANKS-1:0]               bank_open_o;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_o;
  logic [NUM_BANKS-1:0]               act_ok_o;
  logic [NUM_BANKS-1:0]               act_bank_ok_o;
  logic [NUM_BANKS-1:0]               pre_ok_o;
  logic [NUM_BANKS-1:0]               rd_ok_o;
  logic [NUM_BANKS-1:0]               wr_ok_o;
  logic [NUM_BANKS-1:0]               refpb_ok_o;
  logic                               prea_ok_o;
  logic                               ref_ok_o;
  logic                               mrs_ok_o;
  logic                               pde_ok_o;
  logic                               pdx_ok_o;
  logic                               sre_ok_o;
  logic                               srx_ok_o;
  logic                               ref_busy_o;
  logic [NUM_BANKS-1:0]               refpb_busy_o;
  logic                               busy_ext_valid_o;
  logic [         15:0]               busy_ext_cycles_o;
  logic                               busy_timeout_o;

  logic                               started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic [BANK_W-1:0] row_bank;
  logic [BANK_W-1:0] col_bank;
  logic row_bank_cmd;
  logic col_bank_cmd;

  assign row_bank = row_cmd_i.bank[BANK_W-1:0];
  assign col_bank = col_cmd_i.bank[BANK_W-1:0];
  assign row_bank_cmd = row_cmd_i.op inside {ROW_ACT, ROW_PRE, ROW_REFPB};
  assign col_bank_cmd = col_cmd_i.op inside {COL_RD, COL_RDA, COL_WR, COL_WRA};

  // small fixed settings, with both rules of each pair different, and only the commands that
  // the tracker reports ready
  cfg_timing_t setting;

  always_comb begin
    setting        = '0;
    setting.trcd   = 8'd2;
    setting.trp    = 8'd2;
    setting.tras   = 8'd4;
    setting.trc    = 8'd6;
    setting.trrd_l = 8'd2;
    setting.trrd_s = 8'd1;
    setting.tfaw   = 8'd6;
    setting.twtr   = 8'd1;
    setting.twr    = 8'd2;
    setting.trtp   = 8'd2;
    setting.tccd_l = 8'd2;
    setting.tccd_s = 8'd1;
    setting.trtw   = 8'd3;
    setting.rl     = 8'd2;
    setting.wl     = 8'd1;
    setting.tmrd   = 8'd2;
    setting.trfc   = 10'd4;
    setting.trfcpb = 10'd3;
    setting.trefi  = 16'd100;
    setting.txp    = 8'd2;
    setting.txs    = 10'd3;
    setting.tpd    = 8'd2;
    setting.tcksre = 8'd2;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!row_bank_cmd || row_cmd_i.bank < MAX_BANK_W'(NUM_BANKS));
    assume (!col_bank_cmd || col_cmd_i.bank < MAX_BANK_W'(NUM_BANKS));
    assume (!(row_bank_cmd && col_bank_cmd && row_bank == col_bank));
    // as the scheduler asserts, no column command goes with PREA or REF
    assume (!(row_cmd_i.op inside {ROW_PREA, ROW_REF} && col_bank_cmd));
    case (row_cmd_i.op)
      ROW_NOP:   ;
      ROW_ACT:   assume (act_ok_o[row_bank]);
      ROW_PRE:   assume (pre_ok_o[row_bank]);
      ROW_PREA:  assume (prea_ok_o);
      ROW_REF:   assume (ref_ok_o);
      ROW_REFPB: assume (refpb_ok_o[row_bank]);
      ROW_MRS:   assume (mrs_ok_o);
      ROW_PDE:   assume (pde_ok_o);
      ROW_PDX:   assume (pdx_ok_o);
      ROW_SRE:   assume (sre_ok_o);
      ROW_SRX:   assume (srx_ok_o);
      default:   assume (1'b0);
    endcase
    case (col_cmd_i.op)
      COL_NOP: ;
      COL_RD, COL_RDA: assume (rd_ok_o[col_bank]);
      COL_WR, COL_WRA: assume (wr_ok_o[col_bank]);
      default: assume (1'b0);
    endcase
  end

  // The free commands are the choice, which reaches the tracker from a register a cycle later,
  // as from the scheduler's. The check sees the choice, so the readiness is proven with the
  // commands in flight.
  row_cmd_t                 row_cmd_q;
  col_cmd_t                 col_cmd_q;
  logic     [NUM_BANKS-1:0] row_flight_bank_q;
  logic                     row_flight_act_q;
  logic                     row_flight_pc_q;
  logic                     row_flight_prea_q;
  logic     [NUM_BANKS-1:0] col_flight_bank_q;
  logic                     col_flight_rd_q;
  logic                     col_flight_wr_q;
  logic                     col_flight_auto_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_cmd_q <= '0;
      col_cmd_q <= '0;
    end else begin
      row_cmd_q <= row_cmd_i;
      col_cmd_q <= col_cmd_i;
    end
  end

  // the scheduler's decode of the same commands, registered beside them
  flight_register #(
      .NUM_BANKS(NUM_BANKS)
  ) u_flight (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .row_cmd_i (row_cmd_i),
      .col_cmd_i (col_cmd_i),
      .row_bank_o(row_flight_bank_q),
      .row_act_o (row_flight_act_q),
      .row_pc_o  (row_flight_pc_q),
      .row_prea_o(row_flight_prea_q),
      .col_bank_o(col_flight_bank_q),
      .col_rd_o  (col_flight_rd_q),
      .col_wr_o  (col_flight_wr_q),
      .col_auto_o(col_flight_auto_q)
  );

  bhm_timing #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_timing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (setting),
      .busy_limit_i     (16'd2),
      .dev_busy_i       (dev_busy_i),
      .row_cmd_i        (row_cmd_q),
      .col_cmd_i        (col_cmd_q),
      .row_flight_bank_i(row_flight_bank_q),
      .row_flight_act_i (row_flight_act_q),
      .row_flight_pc_i  (row_flight_pc_q),
      .row_flight_prea_i(row_flight_prea_q),
      .col_flight_bank_i(col_flight_bank_q),
      .col_flight_rd_i  (col_flight_rd_q),
      .col_flight_wr_i  (col_flight_wr_q),
      .col_flight_auto_i(col_flight_auto_q),
      .bank_open_o      (bank_open_o),
      .open_row_o       (open_row_o),
      .act_ok_o         (act_ok_o),
      .act_bank_ok_o    (act_bank_ok_o),
      .pre_ok_o         (pre_ok_o),
      .rd_ok_o          (rd_ok_o),
      .wr_ok_o          (wr_ok_o),
      .refpb_ok_o       (refpb_ok_o),
      .prea_ok_o        (prea_ok_o),
      .ref_ok_o         (ref_ok_o),
      .mrs_ok_o         (mrs_ok_o),
      .pde_ok_o         (pde_ok_o),
      .pdx_ok_o         (pdx_ok_o),
      .sre_ok_o         (sre_ok_o),
      .srx_ok_o         (srx_ok_o),
      .ref_busy_o       (ref_busy_o),
      .refpb_busy_o     (refpb_busy_o),
      .busy_ext_valid_o (busy_ext_valid_o),
      .busy_ext_cycles_o(busy_ext_cycles_o),
      .busy_timeout_o   (busy_timeout_o)
  );

  bhm_timing_check #(
      .NUM_BANKS(NUM_BANKS),
      .SINCE_W  (SINCE_W)
  ) u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (setting),
      .row_cmd_i (row_cmd_i),
      .col_cmd_i (col_cmd_i),
      .act_ok_o  (act_ok_o),
      .pre_ok_o  (pre_ok_o),
      .rd_ok_o   (rd_ok_o),
      .wr_ok_o   (wr_ok_o),
      .refpb_ok_o(refpb_ok_o)
  );

endmodule
