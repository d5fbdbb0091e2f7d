`include "bhm_assert.svh"

module bhm_top
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 write address
    input  logic [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           7:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_awlock_i,
    input  logic [           3:0] s_axi_awcache_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic [           3:0] s_axi_awqos_i,
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,

    // AXI4 write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,

    // AXI4 write response
    output logic [AXI_ID_W-1:0] s_axi_bid_o,
    output logic [         1:0] s_axi_bresp_o,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,

    // AXI4 read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [           7:0] s_axi_arlen_i,
    input  logic [           2:0] s_axi_arsize_i,
    input  logic [           1:0] s_axi_arburst_i,
    input  logic                  s_axi_arlock_i,
    input  logic [           3:0] s_axi_arcache_i,
    input  logic [           2:0] s_axi_arprot_i,
    input  logic [           3:0] s_axi_arqos_i,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,

    // AXI4 read data, ruser carries the poison flag
    output logic [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,
    output logic                  s_axi_ruser_o,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,

    // APB4 registers
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [           2:0] apb_pprot_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [          31:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    output logic                  apb_pready_o,
    output logic [          31:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // PHY command interface, one lane per pseudo channel
    output row_cmd_t [NUM_PC-1:0]                  phy_row_cmd_o,
    output col_cmd_t [NUM_PC-1:0]                  phy_col_cmd_o,
    output logic     [NUM_PC-1:0][    BURST_W-1:0] phy_wdata_o,
    output logic     [NUM_PC-1:0][BURST_BYTES-1:0] phy_wben_o,
    input  logic     [NUM_PC-1:0][    BURST_W-1:0] phy_rdata_i,
    input  logic     [NUM_PC-1:0]                  phy_rvalid_i,
    input  logic     [NUM_PC-1:0]                  phy_par_err_i,
    output logic     [NUM_PC-1:0]                  phy_par_clear_o,
    input  logic                                   phy_init_done_i,

    // PHY and controller update handshakes
    input  logic phy_upd_req_i,
    output logic phy_upd_ack_o,
    output logic ctl_upd_req_o,
    input  logic ctl_upd_ack_i,

    // base die sideband and refresh busy, per pseudo channel
    input logic [NUM_PC-1:0][3:0] sb_data_i,
    input logic [NUM_PC-1:0]      sb_strobe_i,
    input logic [NUM_PC-1:0]      dev_busy_i,

    // asynchronous temperature rate code: 0 1X, 1 2X, 2 and 3 4X
    input logic [1:0] temp_rate_i,

    output logic irq_o
);

  `BHM_ASSERT_INIT(NumBanksLegal, NUM_BANKS == 8 || NUM_BANKS == 16 || NUM_BANKS == 32)
  `BHM_ASSERT_INIT(RowBitsLegal, ROW_BITS >= 13 && ROW_BITS <= 16)
  `BHM_ASSERT_INIT(QueueDepthLegal, QUEUE_DEPTH == 32 || QUEUE_DEPTH == 64)

  // configuration from the register block
  cfg_timing_t                                                       cfg_timing;
  logic                                                              tim_commit;
  logic         [    NUM_PC-1:0]                                     tim_commit_done;
  cfg_map_t                                                          cfg_map;
  cfg_refresh_t                                                      cfg_refresh;
  cfg_sched_t                                                        cfg_sched;
  cfg_init_t                                                         cfg_init;
  logic         [           3:0]                                     par_lat;
  cfg_ret_t                                                          cfg_ret;
  logic                                                              ret_clear;
  cfg_power_t                                                        cfg_power;

  // channel status
  ref_status_t  [    NUM_PC-1:0]                                     ref_status;
  pc_stats_t    [    NUM_PC-1:0]                                     pc_stats;
  logic         [    NUM_PC-1:0]                                     par_err_event;
  logic         [    NUM_PC-1:0]                                     busy_timeout_event;
  logic                                                              init_done;
  logic         [    NUM_PC-1:0]                                     pc_done;
  logic         [           1:0]                                     temp_shift;

  // host port to pseudo channels
  logic         [    NUM_PC-1:0]                                     ins_valid;
  line_req_t    [    NUM_PC-1:0]                                     ins_req;
  logic         [    NUM_PC-1:0]                                     ins_ready;
  logic         [    NUM_PC-1:0]                                     wdb_rd_en;
  logic         [    NUM_PC-1:0][      WDB_IDX_W-1:0]                wdb_rd_idx;
  logic         [    NUM_PC-1:0]                                     wdb_rd_half;
  logic         [    NUM_PC-1:0][        BURST_W-1:0]                wdb_rd_data;
  logic         [    NUM_PC-1:0][    BURST_BYTES-1:0]                wdb_rd_ben;
  logic         [    NUM_PC-1:0][WORDS_PER_BURST-1:0]                wdb_rd_poison;
  logic         [    NUM_PC-1:0][                1:0]                wdb_free_valid;
  logic         [    NUM_PC-1:0][                1:0][WDB_IDX_W-1:0] wdb_free_idx;
  // read-modify-write merges and scrub lines
  logic         [    NUM_PC-1:0]                                     merge_valid;
  merge_req_t   [    NUM_PC-1:0]                                     merge_req;
  logic         [    NUM_PC-1:0]                                     merge_ready;
  logic         [    NUM_PC-1:0]                                     scrub_fixed;
  logic                                                              scrub_alloc_req;
  logic                                                              scrub_alloc_gnt;
  logic         [ WDB_IDX_W-1:0]                                     scrub_alloc_idx;
  logic         [    NUM_PC-1:0]                                     scrub_ins_valid;
  int_req_t                                                          scrub_ins_req;
  logic         [    NUM_PC-1:0]                                     scrub_ins_ready;
  logic         [          31:0]                                     scrub_count;
  logic         [          31:0]                                     scrub_fixed_count;
  cfg_scrub_t                                                        cfg_scrub;
  // error log
  logic         [    NUM_PC-1:0]                                     ecc_event_valid;
  ecc_event_t   [    NUM_PC-1:0]                                     ecc_event;
  cfg_errlog_t                                                       cfg_errlog;
  logic                                                              err_clear;
  err_status_t                                                       err_status;
  logic                                                              ecc_ce_event;
  logic                                                              ecc_ue_event;
  logic                                                              ecc_bucket_event;
  // check-burst caches
  logic                                                              cbc_flush;
  logic                                                              cbc_clear;
  logic         [    NUM_PC-1:0]                                     cbc_busy;
  cbc_stats_t   [    NUM_PC-1:0]                                     cbc_stats;

  // splitter to reorder buffer
  logic                                                              rob_alloc_valid;
  logic                                                              rob_alloc_ready;
  logic         [  AXI_ID_W-1:0]                                     rob_alloc_id;
  logic         [           8:0]                                     rob_alloc_beats;
  logic                                                              rob_alloc_last;
  logic                                                              rob_alloc_decerr;
  logic         [ ROB_IDX_W-1:0]                                     rob_alloc_idx;

  // decoded lines into the reorder buffer
  logic         [    NUM_PC-1:0]                                     rob_line_valid;
  rob_line_t    [    NUM_PC-1:0]                                     rob_line;

  // initialization
  logic         [    NUM_PC-1:0]                                     init_cmd_valid;
  row_cmd_t     [    NUM_PC-1:0]                                     init_cmd;
  logic         [    NUM_PC-1:0]                                     init_cmd_ready;
  logic                                                              init_par_clear;

  // maintenance commands: initialization first, then power, updates and the
  // retention mode-register write
  logic         [    NUM_PC-1:0]                                     pwr_cmd_valid;
  row_cmd_t     [    NUM_PC-1:0]                                     pwr_cmd;
  logic         [    NUM_PC-1:0]                                     mnt_cmd_valid;
  row_cmd_t     [    NUM_PC-1:0]                                     mnt_cmd;
  logic         [    NUM_PC-1:0]                                     mnt_cmd_ready;
  logic         [    NUM_PC-1:0]                                     pwr_cmd_ready;
  logic         [    NUM_PC-1:0]                                     sched_enable;
  logic         [    NUM_PC-1:0]                                     host_block;
  logic         [    NUM_PC-1:0]                                     self_refresh;
  logic                                                              sb_resync;
  pwr_state_e                                                        pwr_state;
  logic                                                              upd_overrun_event;

  // pseudo channel state for power management
  logic         [    NUM_PC-1:0]                                     queue_empty;
  logic         [    NUM_PC-1:0]                                     host_empty;
  logic                                                              scrub_hold;
  logic         [    NUM_PC-1:0]                                     ref_due;
  logic         [    NUM_PC-1:0]                                     ref_urgent;
  logic         [    NUM_PC-1:0]                                     banks_closed;
  logic         [    NUM_PC-1:0]                                     port_idle;
  logic         [    NUM_PC-1:0]                                     recovering;
  logic         [    NUM_PC-1:0]                                     dlq_empty;
  logic         [    NUM_PC-1:0]                                     dlq_soon;
  logic         [RET_TIME_W-1:0]                                     dlq_soon_slack;

  // retention
  logic         [    NUM_PC-1:0]                                     dlq_push_valid;
  weak_row_t    [    NUM_PC-1:0]                                     dlq_push_row;
  logic         [    NUM_PC-1:0]                                     dlq_push_ready;
  logic         [    NUM_PC-1:0]                                     dlq_missed;
  dlq_status_t  [    NUM_PC-1:0]                                     dlq_status;
  logic                                                              rate_boost;
  logic                                                              ret_mrs_valid;
  logic         [           7:0]                                     ret_mrs_value;
  logic                                                              ret_mrs_done;
  logic         [    NUM_PC-1:0]                                     sb_idle;
  logic                                                              wheel_wake;
  ret_status_t                                                       ret_status;
  logic                                                              ret_fallback_event;
  logic                                                              wrt_en;
  logic                                                              wrt_we;
  logic         [ WRT_IDX_W-1:0]                                     wrt_idx;
  wrt_entry_t                                                        wrt_wdata;
  wrt_entry_t                                                        wrt_rdata;

  bhm_host_port #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_host_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_map_i         (cfg_map),
      .s_axi_awid_i      (s_axi_awid_i),
      .s_axi_awaddr_i    (s_axi_awaddr_i),
      .s_axi_awlen_i     (s_axi_awlen_i),
      .s_axi_awsize_i    (s_axi_awsize_i),
      .s_axi_awburst_i   (s_axi_awburst_i),
      .s_axi_awlock_i    (s_axi_awlock_i),
      .s_axi_awvalid_i   (s_axi_awvalid_i),
      .s_axi_awready_o   (s_axi_awready_o),
      .s_axi_wdata_i     (s_axi_wdata_i),
      .s_axi_wstrb_i     (s_axi_wstrb_i),
      .s_axi_wlast_i     (s_axi_wlast_i),
      .s_axi_wvalid_i    (s_axi_wvalid_i),
      .s_axi_wready_o    (s_axi_wready_o),
      .s_axi_bid_o       (s_axi_bid_o),
      .s_axi_bresp_o     (s_axi_bresp_o),
      .s_axi_bvalid_o    (s_axi_bvalid_o),
      .s_axi_bready_i    (s_axi_bready_i),
      .s_axi_arid_i      (s_axi_arid_i),
      .s_axi_araddr_i    (s_axi_araddr_i),
      .s_axi_arlen_i     (s_axi_arlen_i),
      .s_axi_arsize_i    (s_axi_arsize_i),
      .s_axi_arburst_i   (s_axi_arburst_i),
      .s_axi_arlock_i    (s_axi_arlock_i),
      .s_axi_arvalid_i   (s_axi_arvalid_i),
      .s_axi_arready_o   (s_axi_arready_o),
      .rob_alloc_valid_o (rob_alloc_valid),
      .rob_alloc_ready_i (rob_alloc_ready),
      .rob_alloc_id_o    (rob_alloc_id),
      .rob_alloc_beats_o (rob_alloc_beats),
      .rob_alloc_last_o  (rob_alloc_last),
      .rob_alloc_decerr_o(rob_alloc_decerr),
      .rob_alloc_idx_i   (rob_alloc_idx),
      .ins_valid_o       (ins_valid),
      .ins_req_o         (ins_req),
      .ins_ready_i       (ins_ready),
      .wdb_rd_en_i       (wdb_rd_en),
      .wdb_rd_idx_i      (wdb_rd_idx),
      .wdb_rd_half_i     (wdb_rd_half),
      .wdb_rd_data_o     (wdb_rd_data),
      .wdb_rd_ben_o      (wdb_rd_ben),
      .wdb_rd_poison_o   (wdb_rd_poison),
      .wdb_free_valid_i  (wdb_free_valid),
      .wdb_free_idx_i    (wdb_free_idx),
      .merge_valid_i     (merge_valid),
      .merge_req_i       (merge_req),
      .merge_ready_o     (merge_ready),
      .scrub_alloc_req_i (scrub_alloc_req),
      .scrub_alloc_gnt_o (scrub_alloc_gnt),
      .scrub_alloc_idx_o (scrub_alloc_idx)
  );

  bhm_rob u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (rob_alloc_valid),
      .alloc_ready_o (rob_alloc_ready),
      .alloc_id_i    (rob_alloc_id),
      .alloc_beats_i (rob_alloc_beats),
      .alloc_last_i  (rob_alloc_last),
      .alloc_decerr_i(rob_alloc_decerr),
      .alloc_idx_o   (rob_alloc_idx),
      .line_valid_i  (rob_line_valid),
      .line_i        (rob_line),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o),
      .s_axi_ruser_o (s_axi_ruser_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i)
  );

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    bhm_pc #(
        .NUM_BANKS  (NUM_BANKS),
        .ROW_BITS   (ROW_BITS),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_pc (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .cfg_timing_i          (cfg_timing),
        .tim_commit_i          (tim_commit),
        .tim_commit_done_o     (tim_commit_done[pc]),
        .cfg_refresh_i         (cfg_refresh),
        .cfg_sched_i           (cfg_sched),
        .par_lat_i             (par_lat),
        .temp_shift_i          (temp_shift),
        .fallback_i            (rate_boost),
        .sched_enable_i        (sched_enable[pc]),
        .host_block_i          (host_block[pc]),
        .refresh_enable_i      (pc_done[pc]),
        .self_refresh_i        (self_refresh[pc]),
        .cfg_ret_i             (cfg_ret),
        .dlq_soon_i            (dlq_soon_slack),
        .dlq_push_valid_i      (dlq_push_valid[pc]),
        .dlq_push_row_i        (dlq_push_row[pc]),
        .dlq_push_ready_o      (dlq_push_ready[pc]),
        .init_cmd_valid_i      (mnt_cmd_valid[pc]),
        .init_cmd_i            (mnt_cmd[pc]),
        .init_cmd_ready_o      (mnt_cmd_ready[pc]),
        .init_par_clear_i      (init_par_clear),
        .ins_valid_i           (ins_valid[pc]),
        .ins_req_i             (ins_req[pc]),
        .ins_ready_o           (ins_ready[pc]),
        .scrub_ins_valid_i     (scrub_ins_valid[pc]),
        .scrub_ins_req_i       (scrub_ins_req),
        .scrub_ins_ready_o     (scrub_ins_ready[pc]),
        .wdb_rd_en_o           (wdb_rd_en[pc]),
        .wdb_rd_idx_o          (wdb_rd_idx[pc]),
        .wdb_rd_half_o         (wdb_rd_half[pc]),
        .wdb_rd_data_i         (wdb_rd_data[pc]),
        .wdb_rd_ben_i          (wdb_rd_ben[pc]),
        .wdb_rd_poison_i       (wdb_rd_poison[pc]),
        .wdb_free_valid_o      (wdb_free_valid[pc][0]),
        .wdb_free_idx_o        (wdb_free_idx[pc][0]),
        .wdb_scrub_free_valid_o(wdb_free_valid[pc][1]),
        .wdb_scrub_free_idx_o  (wdb_free_idx[pc][1]),
        .merge_valid_o         (merge_valid[pc]),
        .merge_req_o           (merge_req[pc]),
        .merge_ready_i         (merge_ready[pc]),
        .scrub_fixed_o         (scrub_fixed[pc]),
        .rob_line_valid_o      (rob_line_valid[pc]),
        .rob_line_o            (rob_line[pc]),
        .phy_row_cmd_o         (phy_row_cmd_o[pc]),
        .phy_col_cmd_o         (phy_col_cmd_o[pc]),
        .phy_wdata_o           (phy_wdata_o[pc]),
        .phy_wben_o            (phy_wben_o[pc]),
        .phy_rdata_i           (phy_rdata_i[pc]),
        .phy_rvalid_i          (phy_rvalid_i[pc]),
        .phy_par_err_i         (phy_par_err_i[pc]),
        .phy_par_clear_o       (phy_par_clear_o[pc]),
        .dev_busy_i            (dev_busy_i[pc]),
        .queue_empty_o         (queue_empty[pc]),
        .host_empty_o          (host_empty[pc]),
        .ref_due_o             (ref_due[pc]),
        .ref_urgent_o          (ref_urgent[pc]),
        .banks_closed_o        (banks_closed[pc]),
        .port_idle_o           (port_idle[pc]),
        .recovering_o          (recovering[pc]),
        .dlq_empty_o           (dlq_empty[pc]),
        .dlq_soon_o            (dlq_soon[pc]),
        .ref_status_o          (ref_status[pc]),
        .stats_o               (pc_stats[pc]),
        .cbc_flush_i           (cbc_flush),
        .cbc_busy_o            (cbc_busy[pc]),
        .cbc_clear_i           (cbc_clear),
        .cbc_stats_o           (cbc_stats[pc]),
        .dlq_status_o          (dlq_status[pc]),
        .dlq_missed_o          (dlq_missed[pc]),
        .par_err_event_o       (par_err_event[pc]),
        .busy_timeout_event_o  (busy_timeout_event[pc]),
        .ecc_event_valid_o     (ecc_event_valid[pc]),
        .ecc_event_o           (ecc_event[pc])
    );
  end

  bhm_temp_filter u_temp_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .temp_rate_i (temp_rate_i),
      .stable_i    (cfg_refresh.temp_stable),
      .temp_shift_o(temp_shift)
  );

  bhm_init u_init (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phy_init_done_i(phy_init_done_i),
      .cfg_init_i     (cfg_init),
      .cfg_timing_i   (cfg_timing),
      .dev_busy_i     (dev_busy_i),
      .busy_limit_i   (cfg_refresh.busy_limit),
      .cmd_valid_o    (init_cmd_valid),
      .cmd_o          (init_cmd),
      .cmd_ready_i    (init_cmd_ready),
      .par_clear_o    (init_par_clear),
      .init_done_o    (init_done),
      .pc_done_o      (pc_done)
  );

  // The initialization sequencer offers commands only before its done flag and the power
  // unit only after it, and each clears its command while the other offers. The two are
  // merged by an OR to keep the done flag off the scheduler's command choice.
  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      mnt_cmd_valid[pc] = init_cmd_valid[pc] || pwr_cmd_valid[pc];
      mnt_cmd[pc]       = init_cmd[pc] | pwr_cmd[pc];
    end
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_mnt_assert
    `BHM_ASSERT(MaintenanceOneSource, !(init_cmd_valid[pc] && pwr_cmd_valid[pc]))
    `BHM_ASSERT(MaintenanceOtherClear, (init_done ? init_cmd[pc] : pwr_cmd[pc]) == '0)
    `BHM_ASSERT(InitReadyAnswersOffer,
                !init_done && mnt_cmd_ready[pc] |-> $past(init_cmd_valid[pc]))
  end

  `BHM_ASSERT(NoReadyAroundDone, $rose(init_done) |-> (mnt_cmd_ready | $past(mnt_cmd_ready)) == '0)

  // Both take the ready of the shared path unmasked. A scheduler reports the take of the
  // last initialization command at least two cycles before the done flag, the sequencer
  // ignores the ready once done, and the power unit clears its taken flags when it leaves
  // its initial state.
  assign init_cmd_ready = mnt_cmd_ready;
  assign pwr_cmd_ready  = mnt_cmd_ready;

  // a deadline entry that turns urgent within the longest update window is served first
  assign dlq_soon_slack = cfg_ret.urgent + RET_TIME_W'(cfg_power.upd_window);

  bhm_retention u_retention (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_ret),
      .clear_i         (ret_clear),
      .trefi_i         (cfg_timing.trefi),
      .temp_shift_i    (temp_shift),
      .init_done_i     (init_done),
      .sb_data_i       (sb_data_i),
      .sb_strobe_i     (sb_strobe_i),
      .sb_resync_i     (sb_resync),
      .win_en_i        (wrt_en),
      .win_we_i        (wrt_we),
      .win_idx_i       (wrt_idx),
      .win_wdata_i     (wrt_wdata),
      .win_rdata_o     (wrt_rdata),
      .dlq_push_valid_o(dlq_push_valid),
      .dlq_push_row_o  (dlq_push_row),
      .dlq_push_ready_i(dlq_push_ready),
      .dlq_missed_i    (dlq_missed),
      .busy_timeout_i  (busy_timeout_event),
      .rate_boost_o    (rate_boost),
      .mrs_valid_o     (ret_mrs_valid),
      .mrs_value_o     (ret_mrs_value),
      .mrs_done_i      (ret_mrs_done),
      .sb_idle_o       (sb_idle),
      .wheel_wake_o    (wheel_wake),
      .status_o        (ret_status),
      .fallback_event_o(ret_fallback_event)
  );

  // patrol scrub is held by the power unit around self-refresh
  bhm_scrub #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_scrub),
      .run_i      (init_done && !scrub_hold),
      .alloc_req_o(scrub_alloc_req),
      .alloc_gnt_i(scrub_alloc_gnt),
      .alloc_idx_i(scrub_alloc_idx),
      .ins_valid_o(scrub_ins_valid),
      .ins_req_o  (scrub_ins_req),
      .ins_ready_i(scrub_ins_ready),
      .fixed_i    (scrub_fixed),
      .count_o    (scrub_count),
      .fixed_o    (scrub_fixed_count)
  );

  bhm_errlog u_errlog (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_errlog),
      .clear_i       (err_clear),
      .event_valid_i (ecc_event_valid),
      .event_i       (ecc_event),
      .status_o      (err_status),
      .ce_event_o    (ecc_ce_event),
      .ue_event_o    (ecc_ue_event),
      .bucket_event_o(ecc_bucket_event)
  );

  bhm_power u_power (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_power),
      .init_done_i    (init_done),
      .queue_empty_i  (queue_empty),
      .host_empty_i   (host_empty),
      .ref_due_i      (ref_due),
      .ref_urgent_i   (ref_urgent),
      .banks_closed_i (banks_closed),
      .port_idle_i    (port_idle),
      .recovering_i   (recovering),
      .dlq_empty_i    (dlq_empty),
      .dlq_soon_i     (dlq_soon),
      .sb_idle_i      (sb_idle),
      .wheel_wake_i   (wheel_wake),
      .scrub_idle_i   (scrub_ins_valid == '0),
      .scrub_hold_o   (scrub_hold),
      .ret_mrs_valid_i(ret_mrs_valid),
      .ret_mrs_value_i(ret_mrs_value),
      .ret_mrs_done_o (ret_mrs_done),
      .sched_enable_o (sched_enable),
      .host_block_o   (host_block),
      .self_refresh_o (self_refresh),
      .cmd_valid_o    (pwr_cmd_valid),
      .cmd_o          (pwr_cmd),
      .cmd_ready_i    (pwr_cmd_ready),
      .sb_resync_o    (sb_resync),
      .phy_upd_req_i  (phy_upd_req_i),
      .phy_upd_ack_o  (phy_upd_ack_o),
      .ctl_upd_req_o  (ctl_upd_req_o),
      .ctl_upd_ack_i  (ctl_upd_ack_i),
      .state_o        (pwr_state),
      .upd_overrun_o  (upd_overrun_event)
  );

  bhm_regs #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pprot_i         (apb_pprot_i),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_pstrb_i         (apb_pstrb_i),
      .apb_pready_o        (apb_pready_o),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .cfg_timing_o        (cfg_timing),
      .tim_commit_o        (tim_commit),
      .tim_commit_done_i   (tim_commit_done),
      .cfg_map_o           (cfg_map),
      .cfg_refresh_o       (cfg_refresh),
      .cfg_sched_o         (cfg_sched),
      .cfg_init_o          (cfg_init),
      .par_lat_o           (par_lat),
      .init_done_i         (init_done),
      .temp_shift_i        (temp_shift),
      .ref_status_i        (ref_status),
      .pc_stats_i          (pc_stats),
      .par_err_event_i     (par_err_event),
      .busy_timeout_event_i(busy_timeout_event),
      .cfg_ret_o           (cfg_ret),
      .ret_clear_o         (ret_clear),
      .ret_status_i        (ret_status),
      .dlq_status_i        (dlq_status),
      .ret_fallback_event_i(ret_fallback_event),
      .wrt_en_o            (wrt_en),
      .wrt_we_o            (wrt_we),
      .wrt_idx_o           (wrt_idx),
      .wrt_wdata_o         (wrt_wdata),
      .wrt_rdata_i         (wrt_rdata),
      .cfg_power_o         (cfg_power),
      .pwr_state_i         (pwr_state),
      .upd_overrun_event_i (upd_overrun_event),
      .cfg_errlog_o        (cfg_errlog),
      .err_clear_o         (err_clear),
      .err_status_i        (err_status),
      .ecc_ce_event_i      (ecc_ce_event),
      .ecc_ue_event_i      (ecc_ue_event),
      .ecc_bucket_event_i  (ecc_bucket_event),
      .cfg_scrub_o         (cfg_scrub),
      .scrub_count_i       (scrub_count),
      .scrub_fixed_i       (scrub_fixed_count),
      .cbc_flush_o         (cbc_flush),
      .cbc_clear_o         (cbc_clear),
      .cbc_busy_i          (cbc_busy),
      .cbc_stats_i         (cbc_stats),
      .irq_o               (irq_o)
  );

endmodule
