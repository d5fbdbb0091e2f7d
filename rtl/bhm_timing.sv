`include "bhm_assert.svh"

module bhm_timing
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input cfg_timing_t        cfg_i,
    input logic        [15:0] busy_limit_i,
    input logic               dev_busy_i,

    // commands chosen in the previous cycle, from the scheduler's register
    input row_cmd_t row_cmd_i,
    input col_cmd_t col_cmd_i,

    // the same commands decoded: the bank of an ACT, PRE or REFPB, an ACT or REFPB, a
    // channel command, a PREA, and the bank and kind of an RD or WR
    input logic [NUM_BANKS-1:0] row_flight_bank_i,
    input logic                 row_flight_act_i,
    input logic                 row_flight_pc_i,
    input logic                 row_flight_prea_i,
    input logic [NUM_BANKS-1:0] col_flight_bank_i,
    input logic                 col_flight_rd_i,
    input logic                 col_flight_wr_i,
    input logic                 col_flight_auto_i,

    // bank state and readiness
    output logic [NUM_BANKS-1:0]               bank_open_o,
    output logic [NUM_BANKS-1:0][ROW_BITS-1:0] open_row_o,
    output logic [NUM_BANKS-1:0]               act_ok_o,
    output logic [NUM_BANKS-1:0]               bank_idle_o,
    output logic [NUM_BANKS-1:0]               act_bank_ok_o,
    output logic [NUM_BANKS-1:0]               pre_ok_o,
    output logic [NUM_BANKS-1:0]               rd_ok_o,
    output logic [NUM_BANKS-1:0]               wr_ok_o,
    output logic [NUM_BANKS-1:0]               refpb_ok_o,
    output logic                               prea_ok_o,
    output logic                               ref_ok_o,
    output logic                               mrs_ok_o,
    output logic                               pde_ok_o,
    output logic                               pdx_ok_o,
    output logic                               sre_ok_o,
    output logic                               srx_ok_o,

    // refresh progress
    output logic                 ref_busy_o,
    output logic [NUM_BANKS-1:0] refpb_busy_o,
    output logic                 busy_ext_valid_o,
    output logic [         15:0] busy_ext_cycles_o,
    output logic                 busy_timeout_o
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned NUM_GROUPS = NUM_BANKS / BANKS_PER_GROUP;
  localparam int unsigned BANK_GROUP_W = BANK_W - 2;
  localparam int unsigned TIME_W = 8;
  localparam int unsigned SUM_W = TIME_W + 1;
  localparam int unsigned RFC_W = 10;
  localparam int unsigned XS_W = 10;
  localparam int unsigned EXT_W = 16;
  localparam int unsigned FAW_ACTS = 4;
  localparam int unsigned FAW_PTR_W = 2;

  // every command reaches the tracker a cycle after its choice
  localparam int unsigned CMD_LAG = 1;

  `BHM_ASSERT_INIT(TimingBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)
  `BHM_ASSERT_INIT(TimingRowBitsLegal, ROW_BITS >= 13 && ROW_BITS <= MAX_ROW_W)

  // command decode
  logic [BANK_W-1:0] row_bank;
  logic [BANK_W-1:0] col_bank;
  logic [BANK_GROUP_W-1:0] row_group;
  logic [BANK_GROUP_W-1:0] col_group;
  logic is_act;
  logic is_pre;
  logic is_prea;
  logic is_ref;
  logic is_refpb;
  logic is_mrs;
  logic is_pde;
  logic is_pdx;
  logic is_sre;
  logic is_srx;
  logic is_rd;
  logic is_wr;
  logic is_auto;
  logic act_event;

  assign row_bank  = row_cmd_i.bank[BANK_W-1:0];
  assign col_bank  = col_cmd_i.bank[BANK_W-1:0];
  assign row_group = row_bank[BANK_W-1:2];
  assign col_group = col_bank[BANK_W-1:2];

  assign is_act    = row_cmd_i.op == ROW_ACT;
  assign is_pre    = row_cmd_i.op == ROW_PRE;
  assign is_prea   = row_cmd_i.op == ROW_PREA;
  assign is_ref    = row_cmd_i.op == ROW_REF;
  assign is_refpb  = row_cmd_i.op == ROW_REFPB;
  assign is_mrs    = row_cmd_i.op == ROW_MRS;
  assign is_pde    = row_cmd_i.op == ROW_PDE;
  assign is_pdx    = row_cmd_i.op == ROW_PDX;
  assign is_sre    = row_cmd_i.op == ROW_SRE;
  assign is_srx    = row_cmd_i.op == ROW_SRX;
  assign is_rd     = col_cmd_i.op == COL_RD || col_cmd_i.op == COL_RDA;
  assign is_wr     = col_cmd_i.op == COL_WR || col_cmd_i.op == COL_WRA;
  assign is_auto   = col_cmd_i.op == COL_RDA || col_cmd_i.op == COL_WRA;
  assign act_event = is_act || is_refpb;

  // derived timings
  logic [SUM_W-1:0] wr_to_pre;
  logic [SUM_W-1:0] wr_to_rd;
  logic [SUM_W-1:0] rd_flight;
  logic [SUM_W-1:0] wr_flight;
  logic [SUM_W-1:0] wr_to_pre_q;
  logic [SUM_W-1:0] wr_to_rd_q;
  logic [SUM_W-1:0] rd_flight_q;
  logic [SUM_W-1:0] wr_flight_q;

  assign wr_to_pre = SUM_W'(cfg_i.wl) + SUM_W'(1) + SUM_W'(cfg_i.twr);
  assign wr_to_rd  = SUM_W'(cfg_i.wl) + SUM_W'(1) + SUM_W'(cfg_i.twtr);
  assign rd_flight = SUM_W'(cfg_i.rl) + SUM_W'(1);
  assign wr_flight = SUM_W'(cfg_i.wl) + SUM_W'(1);

  // The sums reach the timers a cycle after a new set, which keeps the adders off the timer
  // loads. A set is loaded only with an all-bank REF and every bank closed, so no RD or WR can
  // load a timer before the registers follow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_to_pre_q <= '0;
      wr_to_rd_q  <= '0;
      rd_flight_q <= '0;
      wr_flight_q <= '0;
    end else begin
      wr_to_pre_q <= wr_to_pre;
      wr_to_rd_q  <= wr_to_rd;
      rd_flight_q <= rd_flight;
      wr_flight_q <= wr_flight;
    end
  end

  // bank state
  logic [NUM_BANKS-1:0] open_q, open_d;
  logic [NUM_BANKS-1:0] auto_q, auto_d;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] row_q, row_d;
  logic [NUM_BANKS-1:0] row_hit;
  logic [NUM_BANKS-1:0] col_hit;
  logic [NUM_BANKS-1:0] precharge;
  logic [NUM_BANKS-1:0] pre_cmd;
  logic [NUM_BANKS-1:0] auto_fire;
  logic [NUM_BANKS-1:0] rcd_done;
  logic [NUM_BANKS-1:0] rc_done;
  logic [NUM_BANKS-1:0] rp_done;
  logic [NUM_BANKS-1:0] pre_done;
  logic [NUM_BANKS-1:0] rcd_done_next;
  logic [NUM_BANKS-1:0] rc_done_next;
  logic [NUM_BANKS-1:0] rp_done_next;
  logic [NUM_BANKS-1:0] pre_done_next;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_hit[b]   = row_bank == BANK_W'(b);
      col_hit[b]   = col_bank == BANK_W'(b);
      auto_fire[b] = auto_q[b] && pre_done[b];
      pre_cmd[b]   = (is_pre && row_hit[b]) || is_prea;
      precharge[b] = pre_cmd[b] || auto_fire[b];
      open_d[b]    = open_q[b];
      auto_d[b]    = auto_q[b];
      row_d[b]     = row_q[b];
      if (precharge[b]) begin
        open_d[b] = 1'b0;
        auto_d[b] = 1'b0;
      end
      if (is_act && row_hit[b]) begin
        open_d[b] = 1'b1;
        row_d[b]  = row_cmd_i.row[ROW_BITS-1:0];
      end
      if (is_auto && col_hit[b]) auto_d[b] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      auto_q <= '0;
      row_q  <= '0;
    end else begin
      open_q <= open_d;
      auto_q <= auto_d;
      row_q  <= row_d;
    end
  end

  // per-bank timers
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_rcd (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (is_act && row_hit[b]),
        .cycles_i(cfg_i.trcd),
        .done_o  (rcd_done[b]),
        .done_next_o(rcd_done_next[b])
    );

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_rc (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (is_act && row_hit[b]),
        .cycles_i(cfg_i.trc),
        .done_o  (rc_done[b]),
        .done_next_o(rc_done_next[b])
    );

    // an auto-precharge fires in the tracker's own cycle, so it counts one cycle more
    bhm_timing_timer #(
        .WIDTH  (SUM_W),
        .SOURCES(2),
        .LAG    (CMD_LAG)
    ) u_rp (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  ({pre_cmd[b], auto_fire[b]}),
        .cycles_i({SUM_W'(cfg_i.trp), SUM_W'(cfg_i.trp) + SUM_W'(CMD_LAG)}),
        .done_o  (rp_done[b]),
        .done_next_o(rp_done_next[b])
    );

    bhm_timing_timer #(
        .WIDTH  (SUM_W),
        .SOURCES(3),
        .LAG    (CMD_LAG)
    ) u_pre (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  ({is_act && row_hit[b], is_rd && col_hit[b], is_wr && col_hit[b]}),
        .cycles_i({SUM_W'(cfg_i.tras), SUM_W'(cfg_i.trtp), wr_to_pre_q}),
        .done_o  (pre_done[b]),
        .done_next_o(pre_done_next[b])
    );
  end

  // per-group timers, split by same and other group so each rule is exact
  logic [NUM_GROUPS-1:0] rrd_l_done;
  logic [NUM_GROUPS-1:0] rrd_s_done;
  logic [NUM_GROUPS-1:0] ccd_rd_l_done;
  logic [NUM_GROUPS-1:0] ccd_rd_s_done;
  logic [NUM_GROUPS-1:0] ccd_wr_l_done;
  logic [NUM_GROUPS-1:0] ccd_wr_s_done;
  logic [NUM_GROUPS-1:0] rrd_l_done_next;
  logic [NUM_GROUPS-1:0] rrd_s_done_next;
  logic [NUM_GROUPS-1:0] ccd_rd_l_done_next;
  logic [NUM_GROUPS-1:0] ccd_rd_s_done_next;
  logic [NUM_GROUPS-1:0] ccd_wr_l_done_next;
  logic [NUM_GROUPS-1:0] ccd_wr_s_done_next;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic row_in_group;
    logic col_in_group;

    assign row_in_group = row_group == BANK_GROUP_W'(g);
    assign col_in_group = col_group == BANK_GROUP_W'(g);

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_rrd_l (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (act_event && row_in_group),
        .cycles_i(cfg_i.trrd_l),
        .done_o  (rrd_l_done[g]),
        .done_next_o(rrd_l_done_next[g])
    );

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_rrd_s (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (act_event && !row_in_group),
        .cycles_i(cfg_i.trrd_s),
        .done_o  (rrd_s_done[g]),
        .done_next_o(rrd_s_done_next[g])
    );

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_ccd_rd_l (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (is_rd && col_in_group),
        .cycles_i(cfg_i.tccd_l),
        .done_o  (ccd_rd_l_done[g]),
        .done_next_o(ccd_rd_l_done_next[g])
    );

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_ccd_rd_s (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (is_rd && !col_in_group),
        .cycles_i(cfg_i.tccd_s),
        .done_o  (ccd_rd_s_done[g]),
        .done_next_o(ccd_rd_s_done_next[g])
    );

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_ccd_wr_l (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (is_wr && col_in_group),
        .cycles_i(cfg_i.tccd_l),
        .done_o  (ccd_wr_l_done[g]),
        .done_next_o(ccd_wr_l_done_next[g])
    );

    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_ccd_wr_s (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (is_wr && !col_in_group),
        .cycles_i(cfg_i.tccd_s),
        .done_o  (ccd_wr_s_done[g]),
        .done_next_o(ccd_wr_s_done_next[g])
    );
  end

  // four-activation window, one slot per activation in turn
  logic [FAW_PTR_W-1:0] faw_ptr_q;
  logic [ FAW_ACTS-1:0] faw_done;
  logic [ FAW_ACTS-1:0] faw_done_next;
  logic                 faw_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faw_ptr_q <= '0;
    end else if (act_event) begin
      faw_ptr_q <= faw_ptr_q + 1'b1;
    end
  end

  for (genvar i = 0; i < FAW_ACTS; i++) begin : g_faw
    bhm_timing_timer #(
        .WIDTH  (TIME_W),
        .SOURCES(1),
        .LAG    (CMD_LAG)
    ) u_faw (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (act_event && faw_ptr_q == FAW_PTR_W'(i)),
        .cycles_i(cfg_i.tfaw),
        .done_o  (faw_done[i]),
        .done_next_o(faw_done_next[i])
    );
  end

  assign faw_ok = faw_done[faw_ptr_q];

  // pseudo-channel timers
  logic wtr_done;
  logic rtw_done;
  logic mrd_done;
  logic flight_done;
  logic xp_done;
  logic xs_done;
  logic pd_done;
  logic cksre_done;
  logic wtr_done_next;
  logic rtw_done_next;
  logic mrd_done_next;
  logic flight_done_next;
  logic xp_done_next;
  logic xs_done_next;
  logic pd_done_next;
  logic cksre_done_next;

  bhm_timing_timer #(
      .WIDTH  (SUM_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_wtr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_wr),
      .cycles_i(wr_to_rd_q),
      .done_o  (wtr_done),
      .done_next_o(wtr_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (TIME_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_rtw (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_rd),
      .cycles_i(cfg_i.trtw),
      .done_o  (rtw_done),
      .done_next_o(rtw_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (TIME_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_mrd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_mrs),
      .cycles_i(cfg_i.tmrd),
      .done_o  (mrd_done),
      .done_next_o(mrd_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (SUM_W),
      .SOURCES(2),
      .LAG    (CMD_LAG)
  ) u_flight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  ({is_rd, is_wr}),
      .cycles_i({rd_flight_q, wr_flight_q}),
      .done_o  (flight_done),
      .done_next_o(flight_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (TIME_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_xp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_pdx),
      .cycles_i(cfg_i.txp),
      .done_o  (xp_done),
      .done_next_o(xp_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (XS_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_xs (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_srx),
      .cycles_i(cfg_i.txs),
      .done_o  (xs_done),
      .done_next_o(xs_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (TIME_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_pd (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_pde),
      .cycles_i(cfg_i.tpd),
      .done_o  (pd_done),
      .done_next_o(pd_done_next)
  );

  bhm_timing_timer #(
      .WIDTH  (TIME_W),
      .SOURCES(1),
      .LAG    (CMD_LAG)
  ) u_cksre (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (is_sre),
      .cycles_i(cfg_i.tcksre),
      .done_o  (cksre_done),
      .done_next_o(cksre_done_next)
  );

  // power state
  logic power_down_q;
  logic self_refresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_down_q   <= 1'b0;
      self_refresh_q <= 1'b0;
    end else begin
      if (is_pde) power_down_q <= 1'b1;
      else if (is_pdx) power_down_q <= 1'b0;
      if (is_sre) self_refresh_q <= 1'b1;
      else if (is_srx) self_refresh_q <= 1'b0;
    end
  end

  // refresh timing with the busy extension
  localparam int unsigned NUM_REFRESH = NUM_BANKS + 1;
  localparam int unsigned ALL_BANK = NUM_BANKS;

  logic                              ref_busy_q;
  logic [      RFC_W-1:0]            rfc_q;
  logic [      RFC_W-1:0]            rfc_load;
  logic [      RFC_W-1:0]            rfcpb_load;
  logic [  NUM_BANKS-1:0]            refpb_busy_q;
  logic [  NUM_BANKS-1:0][RFC_W-1:0] rfcpb_q;
  logic [NUM_REFRESH-1:0]            due;
  logic [NUM_REFRESH-1:0]            limit_hit;
  logic [NUM_REFRESH-1:0]            refresh_end;
  logic [NUM_REFRESH-1:0][EXT_W-1:0] ext_q;
  logic [NUM_REFRESH-1:0][EXT_W-1:0] ext_over_q;

  // A refresh is due one cycle ahead, so that it ends exactly at tRFC when busy is low. The
  // flag is a register loaded from the next count, which keeps the compare off the report.
  logic [NUM_REFRESH-1:0]            due_now;
  logic [NUM_REFRESH-1:0]            due_q;
  logic [NUM_REFRESH-1:0]            due_d;

  // counted from the choice, like the timers
  assign rfc_load   = (cfg_i.trfc > RFC_W'(CMD_LAG)) ? cfg_i.trfc - RFC_W'(CMD_LAG + 1) : '0;
  assign rfcpb_load = (cfg_i.trfcpb > RFC_W'(CMD_LAG)) ? cfg_i.trfcpb - RFC_W'(CMD_LAG + 1) : '0;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      due_now[b] = refpb_busy_q[b] && rfcpb_q[b] <= RFC_W'(1);
    end
    due_now[ALL_BANK] = ref_busy_q && rfc_q <= RFC_W'(1);
  end

  assign due = due_q;

  // The due flag is raised one cycle ahead of tRFC counted from the choice, while dev_busy_i
  // follows the REF on the pins, so the extension is measured against the pins.
  localparam int unsigned EXT_OFFSET = PHY_PORT_LATENCY + 1;

  logic [EXT_W:0] limit_at_pins;

  assign limit_at_pins = (EXT_W + 1)'(busy_limit_i) + (EXT_W + 1)'(EXT_OFFSET);

  // Busy raised for a later REFpb also extends an earlier one whose tRFCpb has not passed at
  // the pins, and it can rise after the earlier one's due point. Such a REFpb is held until
  // tRFCpb has passed at the pins. No REFpb is picked in the first due cycle of another,
  // because it would reach the pins before that point without being seen here.
  logic [  NUM_BANKS-1:0] followed_q;
  logic [NUM_REFRESH-1:0] followed;
  logic [NUM_REFRESH-1:0] held;
  logic [  NUM_BANKS-1:0] due_first_q;
  logic                   refpb_hold;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_followed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) followed_q[b] <= 1'b0;
      else if ((is_refpb && row_hit[b]) || refresh_end[b]) followed_q[b] <= 1'b0;
      else if (is_refpb && refpb_busy_q[b]) followed_q[b] <= 1'b1;
    end

    assign followed[b] = followed_q[b] || (is_refpb && !row_hit[b]);
  end

  // an all-bank REF never overlaps another refresh
  assign followed[ALL_BANK] = 1'b0;

  for (genvar r = 0; r < NUM_REFRESH; r++) begin : g_held
    assign held[r] = followed[r] && ext_q[r] < EXT_W'(EXT_OFFSET);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) due_first_q <= '0;
    else due_first_q <= due_d[NUM_BANKS-1:0] & ~due_q[NUM_BANKS-1:0];
  end

  assign refpb_hold = due_first_q != '0;

  // Every refresh counts its own extension, so an overlapping REFpb that became due later
  // never ends early when an older one reaches the limit. The limit is compared on the next
  // count and registered, to keep the compare out of the report.
  for (genvar r = 0; r < NUM_REFRESH; r++) begin : g_ext
    logic [EXT_W-1:0] ext_d;

    assign refresh_end[r] = due[r] && (limit_hit[r] || (!dev_busy_i && !held[r]));

    always_comb begin
      if (!due[r] || refresh_end[r]) ext_d = '0;
      else if (ext_q[r] != '1) ext_d = ext_q[r] + 1'b1;
      else ext_d = ext_q[r];
    end

    // the count less the offset to the pins, for the report
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ext_q[r]      <= '0;
        ext_over_q[r] <= '0;
        limit_hit[r]  <= 1'b0;
      end else begin
        ext_q[r]      <= ext_d;
        ext_over_q[r] <= (ext_d > EXT_W'(EXT_OFFSET)) ? ext_d - EXT_W'(EXT_OFFSET) : '0;
        limit_hit[r]  <= ((EXT_W + 1)'(ext_d) >= limit_at_pins) || (ext_d == '1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_busy_q <= 1'b0;
      rfc_q      <= '0;
    end else if (is_ref) begin
      ref_busy_q <= 1'b1;
      rfc_q      <= rfc_load;
    end else begin
      if (refresh_end[ALL_BANK]) ref_busy_q <= 1'b0;
      if (rfc_q != '0) rfc_q <= rfc_q - 1'b1;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_refpb
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refpb_busy_q[b] <= 1'b0;
        rfcpb_q[b]      <= '0;
      end else if (is_refpb && row_hit[b]) begin
        refpb_busy_q[b] <= 1'b1;
        rfcpb_q[b]      <= rfcpb_load;
      end else begin
        if (refresh_end[b]) refpb_busy_q[b] <= 1'b0;
        if (rfcpb_q[b] != '0) rfcpb_q[b] <= rfcpb_q[b] - 1'b1;
      end
    end
  end

  // extension report, one per cycle in which refreshes end
  logic [      EXT_W-1:0]                  stage_due_q;
  logic [      EXT_W-1:0]                  stage_limit_q;
  logic                                    stage_busy_q;
  logic                                    any_end;
  logic                                    any_timeout;
  logic                                    stage_valid_q;
  logic                                    stage_timeout_q;
  logic                                    ext_valid_q;
  logic [      EXT_W-1:0]                  ext_cycles_q;
  logic                                    timeout_q;

  // Every count climbs by one a cycle from its last restart and saturates, so counts never
  // change order while they run. The order is kept as a matrix of pairs instead of comparing
  // counts, and the longest of a set is the oldest member, read by a one-hot pick. Counts that
  // restart together are ordered by index.
  logic [NUM_REFRESH-1:0]                  restart;
  logic [NUM_REFRESH-1:0][NUM_REFRESH-1:0] older;

  for (genvar r = 0; r < NUM_REFRESH; r++) begin : g_restart
    assign restart[r] = !due[r] || refresh_end[r];
  end

  // upper triangle only, the lower half is its complement
  for (genvar i = 0; i < NUM_REFRESH; i++) begin : g_order_row
    for (genvar j = 0; j < NUM_REFRESH; j++) begin : g_order_col
      if (i < j) begin : g_upper
        logic older_q;
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) older_q <= 1'b1;
          else if (restart[j]) older_q <= 1'b1;
          else if (restart[i]) older_q <= 1'b0;
        end
        assign older[i][j] = older_q;
      end else if (i > j) begin : g_lower
        assign older[i][j] = !older[j][i];
      end else begin : g_diag
        assign older[i][j] = 1'b0;
      end
    end
  end

  logic [NUM_REFRESH-1:0] limit_set;
  logic [NUM_REFRESH-1:0] due_pick;
  logic [NUM_REFRESH-1:0] limit_pick;
  logic [      EXT_W-1:0] longest_due;
  logic [      EXT_W-1:0] longest_limit;

  assign limit_set = due & limit_hit;

  always_comb begin
    for (int r = 0; r < NUM_REFRESH; r++) begin
      logic due_beaten;
      logic limit_beaten;
      due_beaten   = 1'b0;
      limit_beaten = 1'b0;
      for (int x = 0; x < NUM_REFRESH; x++) begin
        due_beaten |= due[x] && older[x][r];
        limit_beaten |= limit_set[x] && older[x][r];
      end
      due_pick[r]   = due[r] && !due_beaten;
      limit_pick[r] = limit_set[r] && !limit_beaten;
    end
  end

  always_comb begin
    longest_due   = '0;
    longest_limit = '0;
    for (int r = 0; r < NUM_REFRESH; r++) begin
      if (due_pick[r]) longest_due |= ext_over_q[r];
      if (limit_pick[r]) longest_limit |= ext_over_q[r];
    end
  end

  // The report and the timeout trail the end by two cycles. Both possible sets of ends are
  // reduced and registered, and dev_busy_i is registered beside them to pick one in the second
  // cycle, because it comes straight from the pin. Each count is taken less the offset to the
  // pins, which gives the same longest value.
  logic [EXT_W-1:0] ext_chosen;
  logic             ext_any;

  assign ext_chosen  = stage_busy_q ? stage_limit_q : stage_due_q;
  assign ext_any     = ext_chosen != '0;

  assign any_end     = refresh_end != '0;
  assign any_timeout = (refresh_end & limit_hit) != '0 && dev_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= 1'b0;
      stage_timeout_q <= 1'b0;
      stage_due_q     <= '0;
      stage_limit_q   <= '0;
      stage_busy_q    <= 1'b0;
      ext_valid_q     <= 1'b0;
      ext_cycles_q    <= '0;
      timeout_q       <= 1'b0;
    end else begin
      stage_valid_q   <= any_end;
      stage_timeout_q <= any_timeout;
      stage_due_q     <= longest_due;
      stage_limit_q   <= longest_limit;
      stage_busy_q    <= dev_busy_i;
      ext_valid_q     <= stage_valid_q && ext_any;
      if (stage_valid_q) ext_cycles_q <= ext_chosen;
      timeout_q <= stage_timeout_q;
    end
  end

  // readiness
  logic                 any_cmd_ok;
  logic                 refresh_idle;
  logic                 all_closed;
  logic [NUM_BANKS-1:0] bank_idle;
  logic [NUM_BANKS-1:0] act_ok_now;
  logic [NUM_BANKS-1:0] pre_ok_now;
  logic [NUM_BANKS-1:0] rd_ok_now;
  logic [NUM_BANKS-1:0] wr_ok_now;
  logic [NUM_BANKS-1:0] refpb_ok_now;
  logic                 prea_ok_now;
  logic                 ref_ok_now;
  logic                 mrs_ok_now;
  logic                 pde_ok_now;
  logic                 pdx_ok_now;
  logic                 sre_ok_now;
  logic                 srx_ok_now;

  always_comb begin
    any_cmd_ok = mrd_done && xp_done && xs_done && !power_down_q && !self_refresh_q && !ref_busy_q;
    refresh_idle = !ref_busy_q && refpb_busy_q == '0;
    bank_idle = ~open_q & rp_done & ~refpb_busy_q;
    all_closed = &bank_idle;

    for (int b = 0; b < NUM_BANKS; b++) begin
      act_ok_now[b] = any_cmd_ok && bank_idle[b] && rc_done[b] && rrd_l_done[b/BANKS_PER_GROUP] &&
          rrd_s_done[b/BANKS_PER_GROUP] && faw_ok;
      refpb_ok_now[b] = any_cmd_ok && !refpb_hold && bank_idle[b] && rrd_l_done[b/BANKS_PER_GROUP] &&
          rrd_s_done[b/BANKS_PER_GROUP] && faw_ok;
      pre_ok_now[b] = any_cmd_ok && open_q[b] && !auto_q[b] && pre_done[b];
      rd_ok_now[b] = any_cmd_ok && open_q[b] && !auto_q[b] && rcd_done[b] &&
          ccd_rd_l_done[b/BANKS_PER_GROUP] && ccd_rd_s_done[b/BANKS_PER_GROUP] && wtr_done;
      wr_ok_now[b] = any_cmd_ok && open_q[b] && !auto_q[b] && rcd_done[b] &&
          ccd_wr_l_done[b/BANKS_PER_GROUP] && ccd_wr_s_done[b/BANKS_PER_GROUP] && rtw_done;
    end

    prea_ok_now = any_cmd_ok && &pre_done;
    ref_ok_now  = any_cmd_ok && all_closed && refresh_idle;
    mrs_ok_now  = any_cmd_ok && all_closed && refresh_idle;
    pde_ok_now  = any_cmd_ok && refresh_idle && flight_done && auto_q == '0;
    sre_ok_now  = any_cmd_ok && refresh_idle && flight_done && all_closed;
    pdx_ok_now  = power_down_q ? pd_done : any_cmd_ok;
    srx_ok_now  = self_refresh_q ? cksre_done : any_cmd_ok;
  end

  // The bank readiness that the picks read comes from flops, loaded with the same terms
  // taken from the next state of the banks and timers. It is the readiness of the current
  // state, which an assertion checks, and the picks start a cycle with it.
  logic                 ref_busy_next;
  logic [NUM_BANKS-1:0] refpb_busy_next;
  logic                 power_down_next;
  logic                 self_refresh_next;
  logic [FAW_PTR_W-1:0] faw_ptr_next;
  logic                 any_cmd_ok_next;
  logic [NUM_BANKS-1:0] bank_idle_next;
  logic [NUM_BANKS-1:0] act_ok_d;
  logic [NUM_BANKS-1:0] pre_ok_d;
  logic [NUM_BANKS-1:0] rd_ok_d;
  logic [NUM_BANKS-1:0] wr_ok_d;
  logic [NUM_BANKS-1:0] act_ok_q;
  logic [NUM_BANKS-1:0] pre_ok_q;
  logic [NUM_BANKS-1:0] rd_ok_q;
  logic [NUM_BANKS-1:0] wr_ok_q;

  always_comb begin
    ref_busy_next = is_ref || (ref_busy_q && !refresh_end[ALL_BANK]);
    for (int b = 0; b < NUM_BANKS; b++) begin
      refpb_busy_next[b] = (is_refpb && row_hit[b]) || (refpb_busy_q[b] && !refresh_end[b]);
    end
    power_down_next = is_pde || (power_down_q && !is_pdx);
    self_refresh_next = is_sre || (self_refresh_q && !is_srx);
    faw_ptr_next = act_event ? faw_ptr_q + 1'b1 : faw_ptr_q;

    any_cmd_ok_next = mrd_done_next && xp_done_next && xs_done_next && !power_down_next &&
        !self_refresh_next && !ref_busy_next;
    bank_idle_next = ~open_d & rp_done_next & ~refpb_busy_next;

    for (int b = 0; b < NUM_BANKS; b++) begin
      act_ok_d[b] = any_cmd_ok_next && bank_idle_next[b] && rc_done_next[b] &&
          rrd_l_done_next[b/BANKS_PER_GROUP] && rrd_s_done_next[b/BANKS_PER_GROUP] &&
          faw_done_next[faw_ptr_next];
      pre_ok_d[b] = any_cmd_ok_next && open_d[b] && !auto_d[b] && pre_done_next[b];
      rd_ok_d[b] = any_cmd_ok_next && open_d[b] && !auto_d[b] && rcd_done_next[b] &&
          ccd_rd_l_done_next[b/BANKS_PER_GROUP] && ccd_rd_s_done_next[b/BANKS_PER_GROUP] &&
          wtr_done_next;
      wr_ok_d[b] = any_cmd_ok_next && open_d[b] && !auto_d[b] && rcd_done_next[b] &&
          ccd_wr_l_done_next[b/BANKS_PER_GROUP] && ccd_wr_s_done_next[b/BANKS_PER_GROUP] &&
          rtw_done_next;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      due_d[b] = refpb_busy_next[b] &&
          ((is_refpb && row_hit[b]) ? rfcpb_load <= RFC_W'(1) : rfcpb_q[b] <= RFC_W'(2));
    end
    due_d[ALL_BANK] = ref_busy_next && (is_ref ? rfc_load <= RFC_W'(1) : rfc_q <= RFC_W'(2));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) due_q <= '0;
    else due_q <= due_d;
  end

  // after reset every bank is closed and every timer done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_ok_q <= '1;
      pre_ok_q <= '0;
      rd_ok_q  <= '0;
      wr_ok_q  <= '0;
    end else begin
      act_ok_q <= act_ok_d;
      pre_ok_q <= pre_ok_d;
      rd_ok_q  <= rd_ok_d;
      wr_ok_q  <= wr_ok_d;
    end
  end

  // window of an activation that follows one still in flight, from the next state
  logic faw_after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) faw_after_q <= 1'b1;
    else faw_after_q <= faw_done_next[FAW_PTR_W'(faw_ptr_next+1'b1)];
  end

  // Commands in flight. The register of the scheduler holds the commands chosen in the
  // previous cycle, which the state above has not counted yet. A rule from such a command to
  // one chosen now is one cycle long, so readiness is masked for every rule of two cycles or
  // more. Rules of one cycle, such as tCCD of consecutive bursts, are left alone.
  logic                  gap_rrd_l_q;
  logic                  gap_rrd_s_q;
  logic                  gap_ccd_l_q;
  logic                  gap_ccd_s_q;
  logic                  gap_rtw_q;
  logic                  gap_wtr_q;
  logic                  gap_rtp_q;
  logic                  gap_wtp_q;
  logic                  gap_rp_q;
  logic                  flight_any;
  logic                  flight_pc;
  logic                  flight_bank_row;
  logic [NUM_GROUPS-1:0] flight_act_group;
  logic [NUM_GROUPS-1:0] flight_col_group;
  logic [ NUM_BANKS-1:0] row_bank_mask;
  logic [ NUM_BANKS-1:0] act_mask;
  logic [ NUM_BANKS-1:0] pre_mask;
  logic [ NUM_BANKS-1:0] rd_mask;
  logic [ NUM_BANKS-1:0] wr_mask;


  // The rules of two cycles or more are registered from the active set, which changes only
  // at an all-bank REF, and no command follows a REF within two cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_rrd_l_q <= 1'b1;
      gap_rrd_s_q <= 1'b1;
      gap_ccd_l_q <= 1'b1;
      gap_ccd_s_q <= 1'b1;
      gap_rtw_q <= 1'b1;
      gap_wtr_q <= 1'b1;
      gap_rtp_q <= 1'b1;
      gap_wtp_q <= 1'b1;
      gap_rp_q <= 1'b1;
    end else begin
      gap_rrd_l_q <= cfg_i.trrd_l > TIME_W'(1);
      gap_rrd_s_q <= cfg_i.trrd_s > TIME_W'(1);
      gap_ccd_l_q <= cfg_i.tccd_l > TIME_W'(1);
      gap_ccd_s_q <= cfg_i.tccd_s > TIME_W'(1);
      gap_rtw_q <= cfg_i.trtw > TIME_W'(1);
      gap_wtr_q <= wr_to_rd > SUM_W'(1);
      gap_rtp_q <= cfg_i.trtp > TIME_W'(1);
      gap_wtp_q <= wr_to_pre > SUM_W'(1);
      gap_rp_q <= cfg_i.trp > TIME_W'(1);
    end
  end

  // The masks take the commands decoded in the scheduler's register, so that readiness is
  // masked a gate or two from flops. The decode of row_cmd_i and col_cmd_i stays for the
  // state above and for the check below.
  assign flight_bank_row = is_act || is_pre || is_refpb;
  assign flight_pc = is_prea || is_ref || is_mrs || is_pde || is_pdx || is_sre || is_srx;
  assign flight_any = row_flight_pc_i || row_flight_bank_i != '0 || col_flight_rd_i ||
      col_flight_wr_i;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      flight_act_group[g] = row_flight_act_i &&
          row_flight_bank_i[g*BANKS_PER_GROUP+:BANKS_PER_GROUP] != '0;
      flight_col_group[g] = col_flight_bank_i[g*BANKS_PER_GROUP+:BANKS_PER_GROUP] != '0;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic same_row_group;
      logic same_col_group;
      same_row_group = flight_act_group[b/BANKS_PER_GROUP];
      same_col_group = flight_col_group[b/BANKS_PER_GROUP];

      row_bank_mask[b] = row_flight_pc_i || row_flight_bank_i[b];

      act_mask[b] = row_bank_mask[b] || (row_flight_act_i &&
          (!faw_after_q || (same_row_group ? gap_rrd_l_q : gap_rrd_s_q)));
      pre_mask[b] = row_bank_mask[b] || (col_flight_bank_i[b] &&
          (col_flight_auto_i || (col_flight_rd_i && gap_rtp_q) || (col_flight_wr_i && gap_wtp_q)));
      rd_mask[b] = row_bank_mask[b] || (col_flight_auto_i && col_flight_bank_i[b]) ||
          (col_flight_rd_i && (same_col_group ? gap_ccd_l_q : gap_ccd_s_q)) ||
          (col_flight_wr_i && gap_wtr_q);
      wr_mask[b] = row_bank_mask[b] || (col_flight_auto_i && col_flight_bank_i[b]) ||
          (col_flight_wr_i && (same_col_group ? gap_ccd_l_q : gap_ccd_s_q)) ||
          (col_flight_rd_i && gap_rtw_q);
    end
  end

  // the idle banks that the refresh engine and the deadline queue choose from
  logic [NUM_BANKS-1:0] idle_mask;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      idle_mask[b] = row_flight_bank_i[b] || (row_flight_prea_i && gap_rp_q);
    end
  end

  // decode of the commands in the register, against which the scheduler's flags are checked
  logic [NUM_BANKS-1:0] flight_row_bank_ref;
  logic [NUM_BANKS-1:0] flight_col_bank_ref;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      flight_row_bank_ref[b] = flight_bank_row && row_hit[b];
      flight_col_bank_ref[b] = (is_rd || is_wr) && col_hit[b];
    end
  end

  assign bank_idle_o       = bank_idle & ~idle_mask;
  assign act_bank_ok_o     = bank_idle & rc_done & ~idle_mask;
  assign act_ok_o          = act_ok_q & ~act_mask;
  assign pre_ok_o          = pre_ok_q & ~pre_mask;
  assign rd_ok_o           = rd_ok_q & ~rd_mask;
  assign wr_ok_o           = wr_ok_q & ~wr_mask;
  assign refpb_ok_o        = refpb_ok_now & ~act_mask;
  assign prea_ok_o         = prea_ok_now && !flight_any;
  assign ref_ok_o          = ref_ok_now && !flight_any;
  assign mrs_ok_o          = mrs_ok_now && !flight_any;
  assign pde_ok_o          = pde_ok_now && !flight_any;
  assign pdx_ok_o          = pdx_ok_now && !flight_any;
  assign sre_ok_o          = sre_ok_now && !flight_any;
  assign srx_ok_o          = srx_ok_now && !flight_any;
  assign bank_open_o       = open_q;
  assign open_row_o        = row_q;
  assign ref_busy_o        = ref_busy_q;
  assign refpb_busy_o      = refpb_busy_q;
  assign busy_ext_valid_o  = ext_valid_q;
  assign busy_ext_cycles_o = ext_cycles_q;
  assign busy_timeout_o    = timeout_q;

  logic unused_fields;
  assign unused_fields = ^{flight_done_next, pd_done_next, cksre_done_next, row_cmd_i.bank, row_cmd_i.row, row_cmd_i.par, col_cmd_i.bank,
                           col_cmd_i.col, col_cmd_i.par, cfg_i.trefi};

  // a command arriving here was legal when it was chosen, against the masked readiness
  logic [NUM_BANKS-1:0] act_ok_past_q;
  logic [NUM_BANKS-1:0] pre_ok_past_q;
  logic [NUM_BANKS-1:0] rd_ok_past_q;
  logic [NUM_BANKS-1:0] wr_ok_past_q;
  logic [NUM_BANKS-1:0] refpb_ok_past_q;
  logic [          6:0] pc_ok_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_ok_past_q   <= '0;
      pre_ok_past_q   <= '0;
      rd_ok_past_q    <= '0;
      wr_ok_past_q    <= '0;
      refpb_ok_past_q <= '0;
      pc_ok_past_q    <= '0;
    end else begin
      act_ok_past_q   <= act_ok_o;
      pre_ok_past_q   <= pre_ok_o;
      rd_ok_past_q    <= rd_ok_o;
      wr_ok_past_q    <= wr_ok_o;
      refpb_ok_past_q <= refpb_ok_o;
      pc_ok_past_q    <= {prea_ok_o, ref_ok_o, mrs_ok_o, pde_ok_o, pdx_ok_o, sre_ok_o, srx_ok_o};
    end
  end

  `BHM_ASSERT(ActLegal, is_act |-> act_ok_past_q[row_bank])
  `BHM_ASSERT(PreLegal, is_pre |-> pre_ok_past_q[row_bank])
  `BHM_ASSERT(PreaLegal, is_prea |-> pc_ok_past_q[6])
  `BHM_ASSERT(RefLegal, is_ref |-> pc_ok_past_q[5])
  `BHM_ASSERT(RefpbLegal, is_refpb |-> refpb_ok_past_q[row_bank])
  `BHM_ASSERT(MrsLegal, is_mrs |-> pc_ok_past_q[4])
  `BHM_ASSERT(PdeLegal, is_pde |-> pc_ok_past_q[3])
  `BHM_ASSERT(PdxLegal, is_pdx |-> pc_ok_past_q[2])
  `BHM_ASSERT(SreLegal, is_sre |-> pc_ok_past_q[1])
  `BHM_ASSERT(SrxLegal, is_srx |-> pc_ok_past_q[0])
  `BHM_ASSERT(RdLegal, is_rd |-> rd_ok_past_q[col_bank])
  `BHM_ASSERT(WrLegal, is_wr |-> wr_ok_past_q[col_bank])

  // bank fields in range, and one bank never gets a row and a column command together
  if (NUM_BANKS < MAX_BANKS) begin : g_bank_range
    `BHM_ASSERT(RowBankInRange,
                (is_act || is_pre || is_refpb) |-> row_cmd_i.bank < MAX_BANK_W'(NUM_BANKS))
    `BHM_ASSERT(ColBankInRange, (is_rd || is_wr) |-> col_cmd_i.bank < MAX_BANK_W'(NUM_BANKS))
  end
  `BHM_ASSERT(RowColSameBank,
              (is_act || is_pre || is_refpb) && (is_rd || is_wr) |-> row_bank != col_bank)
  `BHM_ASSERT(
      SumsSettled,
      (is_rd || is_wr) |-> wr_to_pre_q == wr_to_pre && wr_to_rd_q == wr_to_rd && rd_flight_q == rd_flight && wr_flight_q == wr_flight)
  `BHM_ASSERT(RefreshLongEnough, is_ref |-> cfg_i.trfc >= RFC_W'(2))
  `BHM_ASSERT(RefpbLongEnough, is_refpb |-> cfg_i.trfcpb >= RFC_W'(2))

  // readiness invariants
  `BHM_ASSERT(DueFromNextCount, due_q == due_now)
  for (genvar r = 0; r < NUM_REFRESH; r++) begin : g_ext_check
    `BHM_ASSERT(
        ExtOverFollowsCount,
        ext_over_q[r] == ((ext_q[r] > EXT_W'(EXT_OFFSET)) ? ext_q[r] - EXT_W'(EXT_OFFSET) : '0))
  end
  for (genvar i = 0; i < NUM_REFRESH; i++) begin : g_order_check
    for (genvar j = i + 1; j < NUM_REFRESH; j++) begin : g_pair
      `BHM_ASSERT(OrderFollowsCounts, older[i][j] ? ext_q[i] >= ext_q[j] : ext_q[j] >= ext_q[i])
    end
    `BHM_ASSERT(LongestDueCovers, due[i] |-> longest_due >= ext_over_q[i])
    `BHM_ASSERT(LongestLimitCovers, limit_set[i] |-> longest_limit >= ext_over_q[i])
  end
  `BHM_ASSERT(DuePickOneHot, $onehot0(due_pick) && (due_pick != '0) == (due != '0))
  `BHM_ASSERT(LimitPickOneHot, $onehot0(limit_pick) && (limit_pick != '0) == (limit_set != '0))
  `BHM_ASSERT(
      ReadinessFromNextState,
      act_ok_q == act_ok_now && pre_ok_q == pre_ok_now && rd_ok_q == rd_ok_now && wr_ok_q == wr_ok_now)
  `BHM_ASSERT(ColOkOpen, ((pre_ok_o | rd_ok_o | wr_ok_o) & ~open_q) == '0)
  `BHM_ASSERT(ActOkClosed, ((act_ok_o | refpb_ok_o) & open_q) == '0)
  `BHM_ASSERT(
      FlightMasksBank,
      flight_bank_row |-> !act_ok_o[row_bank] && !pre_ok_o[row_bank] && !rd_ok_o[row_bank] && !wr_ok_o[row_bank] && !refpb_ok_o[row_bank])
  `BHM_ASSERT(
      FlightMasksChannel,
      flight_pc |-> act_ok_o == '0 && pre_ok_o == '0 && rd_ok_o == '0 && wr_ok_o == '0 && refpb_ok_o == '0 && !ref_ok_o && !pdx_ok_o)
  `BHM_ASSERT(RefreshBankClosed, (refpb_busy_q & open_q) == '0)
  `BHM_ASSERT(AllBankRefreshClosed, ref_busy_q |-> open_q == '0)
  `BHM_ASSERT(NotBothLowPower, !(power_down_q && self_refresh_q))
  `BHM_ASSERT(RefNotWithRefpb, ref_busy_q |-> refpb_busy_q == '0)

`ifndef SYNTHESIS
  // A REFpb of another bank that reaches the pins before this bank's tRFCpb has passed there
  // finds this bank's REFpb running, and that REFpb then ends no earlier than its tRFCpb at
  // the pins.
  localparam int unsigned PIN_LAG = PHY_PORT_LATENCY - CMD_LAG;

  logic [NUM_BANKS-1:0][RFC_W:0] refpb_age_q;
  logic [NUM_BANKS-1:0]          refpb_early_q;
  logic [NUM_BANKS-1:0]          refpb_early_now;
  logic [NUM_BANKS-1:0]          refpb_early;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_shared_busy
    assign refpb_early_now[b] = is_refpb && !row_hit[b] &&
        refpb_age_q[b] < (RFC_W + 1)'(cfg_i.trfcpb);
    assign refpb_early[b] = refpb_early_q[b] || refpb_early_now[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refpb_age_q[b]   <= '1;
        refpb_early_q[b] <= 1'b0;
      end else if (is_refpb && row_hit[b]) begin
        refpb_age_q[b]   <= (RFC_W + 1)'(1);
        refpb_early_q[b] <= 1'b0;
      end else begin
        if (refpb_age_q[b] != '1) refpb_age_q[b] <= refpb_age_q[b] + 1'b1;
        refpb_early_q[b] <= refpb_early[b];
      end
    end

    `BHM_ASSERT(SharedBusyRunning, refpb_early_now[b] |-> refpb_busy_q[b])
    `BHM_ASSERT(SharedBusyEnd,
                refresh_end[b] && refpb_early[b] |->
                    refpb_age_q[b] >= (RFC_W + 1)'(cfg_i.trfcpb) + (RFC_W + 1)'(PIN_LAG))
  end
`endif

  `BHM_ASSERT(TimeoutReported, any_timeout |-> ##2 busy_timeout_o)
  `BHM_COVER(TimeoutWithLaterDue, any_timeout && (due & ~refresh_end) != '0)
  `BHM_ASSERT(
      FlightRowDecoded,
      row_flight_bank_i == flight_row_bank_ref && row_flight_act_i == act_event && row_flight_pc_i == flight_pc && row_flight_prea_i == is_prea)
  `BHM_ASSERT(
      FlightColDecoded,
      col_flight_bank_i == flight_col_bank_ref && col_flight_rd_i == is_rd && col_flight_wr_i == is_wr && col_flight_auto_i == is_auto)
  `BHM_ASSERT_KNOWN(RowOpKnown, row_cmd_i.op)
  `BHM_ASSERT_KNOWN(ColOpKnown, col_cmd_i.op)
  `BHM_ASSERT_KNOWN(DevBusyKnown, dev_busy_i)

endmodule
