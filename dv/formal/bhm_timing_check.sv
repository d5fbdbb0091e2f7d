`include "bhm_assert.svh"

module bhm_timing_check
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,

    // cycles since a command, saturating, so no rule may exceed 2 ** SINCE_W - 1
    parameter int unsigned SINCE_W = 10,

    localparam int unsigned BANK_W     = $clog2(NUM_BANKS),
    localparam int unsigned GROUP_LSB  = $clog2(BANKS_PER_GROUP),
    localparam int unsigned NUM_GROUPS = NUM_BANKS >> GROUP_LSB
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input cfg_timing_t                 cfg_i,
    input row_cmd_t                    row_cmd_i,
    input col_cmd_t                    col_cmd_i,
    input logic        [NUM_BANKS-1:0] act_ok_o,
    input logic        [NUM_BANKS-1:0] pre_ok_o,
    input logic        [NUM_BANKS-1:0] rd_ok_o,
    input logic        [NUM_BANKS-1:0] wr_ok_o,
    input logic        [NUM_BANKS-1:0] refpb_ok_o
);

  typedef logic [SINCE_W-1:0] since_t;

  function automatic since_t older(since_t since);
    return (since == '1) ? since : since + 1'b1;
  endfunction

  function automatic logic kept(since_t since, int unsigned cycles);
    return since >= SINCE_W'(cycles);
  endfunction

  // command decode
  logic [BANK_W-1:0] row_bank;
  logic [BANK_W-1:0] col_bank;
  logic act;
  logic pre;
  logic prea;
  logic refpb;
  logic rd;
  logic wr;
  logic col_auto;
  logic activation;

  assign row_bank   = row_cmd_i.bank[BANK_W-1:0];
  assign col_bank   = col_cmd_i.bank[BANK_W-1:0];
  assign act        = row_cmd_i.op == ROW_ACT;
  assign pre        = row_cmd_i.op == ROW_PRE;
  assign prea       = row_cmd_i.op == ROW_PREA;
  assign refpb      = row_cmd_i.op == ROW_REFPB;
  assign rd         = col_cmd_i.op == COL_RD || col_cmd_i.op == COL_RDA;
  assign wr         = col_cmd_i.op == COL_WR || col_cmd_i.op == COL_WRA;
  assign col_auto   = col_cmd_i.op == COL_RDA || col_cmd_i.op == COL_WRA;
  assign activation = act || refpb;

  // rule lengths
  int unsigned wr_to_pre;
  int unsigned wr_to_rd;

  assign wr_to_pre = int'(cfg_i.wl) + 1 + int'(cfg_i.twr);
  assign wr_to_rd  = int'(cfg_i.wl) + 1 + int'(cfg_i.twtr);

  // shadow bank state
  logic   [ NUM_BANKS-1:0] open_q;
  logic   [ NUM_BANKS-1:0] auto_q;
  since_t [ NUM_BANKS-1:0] since_act_q;
  since_t [ NUM_BANKS-1:0] since_pre_q;
  since_t [ NUM_BANKS-1:0] since_rd_q;
  since_t [ NUM_BANKS-1:0] since_wr_q;
  since_t [NUM_GROUPS-1:0] since_group_act_q;
  since_t [NUM_GROUPS-1:0] since_group_rd_q;
  since_t [NUM_GROUPS-1:0] since_group_wr_q;
  since_t                  since_any_rd_q;
  since_t                  since_any_wr_q;

  // the last four activations, newest first
  since_t [           3:0] since_window_q;

  logic   [ NUM_BANKS-1:0] pre_rules;
  logic   [ NUM_BANKS-1:0] auto_close;

  // an auto-precharge closes its bank at the first cycle a PRE would be legal
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      pre_rules[b] = kept(since_act_q[b], cfg_i.tras) && kept(since_rd_q[b], cfg_i.trtp) &&
          kept(since_wr_q[b], wr_to_pre);
      auto_close[b] = auto_q[b] && pre_rules[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= '0;
      auto_q            <= '0;
      since_act_q       <= '1;
      since_pre_q       <= '1;
      since_rd_q        <= '1;
      since_wr_q        <= '1;
      since_group_act_q <= '1;
      since_group_rd_q  <= '1;
      since_group_wr_q  <= '1;
      since_any_rd_q    <= '1;
      since_any_wr_q    <= '1;
      since_window_q    <= '1;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        since_act_q[b] <= older(since_act_q[b]);
        since_pre_q[b] <= older(since_pre_q[b]);
        since_rd_q[b]  <= older(since_rd_q[b]);
        since_wr_q[b]  <= older(since_wr_q[b]);
        if ((pre && row_bank == BANK_W'(b)) || prea || auto_close[b]) begin
          open_q[b]      <= 1'b0;
          auto_q[b]      <= 1'b0;
          since_pre_q[b] <= since_t'(1);
        end
        if (act && row_bank == BANK_W'(b)) begin
          open_q[b]      <= 1'b1;
          since_act_q[b] <= since_t'(1);
        end
        if (rd && col_bank == BANK_W'(b)) since_rd_q[b] <= since_t'(1);
        if (wr && col_bank == BANK_W'(b)) since_wr_q[b] <= since_t'(1);
        if (col_auto && col_bank == BANK_W'(b)) auto_q[b] <= 1'b1;
      end

      for (int g = 0; g < NUM_GROUPS; g++) begin
        since_group_act_q[g] <= older(since_group_act_q[g]);
        since_group_rd_q[g]  <= older(since_group_rd_q[g]);
        since_group_wr_q[g]  <= older(since_group_wr_q[g]);
        if (activation && (row_bank >> GROUP_LSB) == g) since_group_act_q[g] <= since_t'(1);
        if (rd && (col_bank >> GROUP_LSB) == g) since_group_rd_q[g] <= since_t'(1);
        if (wr && (col_bank >> GROUP_LSB) == g) since_group_wr_q[g] <= since_t'(1);
      end

      since_any_rd_q <= rd ? since_t'(1) : older(since_any_rd_q);
      since_any_wr_q <= wr ? since_t'(1) : older(since_any_wr_q);

      if (activation) begin
        since_window_q[0] <= since_t'(1);
        for (int i = 1; i < 4; i++) since_window_q[i] <= older(since_window_q[i-1]);
      end else begin
        for (int i = 0; i < 4; i++) since_window_q[i] <= older(since_window_q[i]);
      end
    end
  end

  // rules per bank, from the shadow state
  logic [NUM_BANKS-1:0] rrd_met;
  logic [NUM_BANKS-1:0] ccd_rd_met;
  logic [NUM_BANKS-1:0] ccd_wr_met;
  logic                 faw_met;
  logic [NUM_BANKS-1:0] act_rules;
  logic [NUM_BANKS-1:0] refpb_rules;
  logic [NUM_BANKS-1:0] rd_rules;
  logic [NUM_BANKS-1:0] wr_rules;
  logic [NUM_BANKS-1:0] pre_legal;

  assign faw_met = kept(since_window_q[3], cfg_i.tfaw);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rrd_met[b]    = 1'b1;
      ccd_rd_met[b] = 1'b1;
      ccd_wr_met[b] = 1'b1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((b >> GROUP_LSB) == g) begin
          rrd_met[b]    = rrd_met[b] && kept(since_group_act_q[g], cfg_i.trrd_l);
          ccd_rd_met[b] = ccd_rd_met[b] && kept(since_group_rd_q[g], cfg_i.tccd_l);
          ccd_wr_met[b] = ccd_wr_met[b] && kept(since_group_wr_q[g], cfg_i.tccd_l);
        end else begin
          rrd_met[b]    = rrd_met[b] && kept(since_group_act_q[g], cfg_i.trrd_s);
          ccd_rd_met[b] = ccd_rd_met[b] && kept(since_group_rd_q[g], cfg_i.tccd_s);
          ccd_wr_met[b] = ccd_wr_met[b] && kept(since_group_wr_q[g], cfg_i.tccd_s);
        end
      end

      refpb_rules[b] = !open_q[b] && kept(since_pre_q[b], cfg_i.trp) && rrd_met[b] && faw_met;
      act_rules[b] = refpb_rules[b] && kept(since_act_q[b], cfg_i.trc);
      rd_rules[b] = open_q[b] && !auto_q[b] && kept(since_act_q[b], cfg_i.trcd) && ccd_rd_met[b] &&
          kept(since_any_wr_q, wr_to_rd);
      wr_rules[b] = open_q[b] && !auto_q[b] && kept(since_act_q[b], cfg_i.trcd) && ccd_wr_met[b] &&
          kept(since_any_rd_q, cfg_i.trtw);
      pre_legal[b] = open_q[b] && !auto_q[b] && pre_rules[b];
    end
  end

  // nothing is ready while a rule it must keep is unmet
  `BHM_ASSERT(TimingActRules, (act_ok_o & ~act_rules) == '0)
  `BHM_ASSERT(TimingRefpbRules, (refpb_ok_o & ~refpb_rules) == '0)
  `BHM_ASSERT(TimingRdRules, (rd_ok_o & ~rd_rules) == '0)
  `BHM_ASSERT(TimingWrRules, (wr_ok_o & ~wr_rules) == '0)
  `BHM_ASSERT(TimingPreRules, (pre_ok_o & ~pre_legal) == '0)

endmodule
