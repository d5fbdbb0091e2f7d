`include "bhm_assert.svh"

module tb_top
  import bhm_pkg::*;
  import bhm_tb_pkg::*;
  import bhm_ecc_ref_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
);

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam realtime CLK_HALF = 1.25ns;
  localparam longint HANG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(CLK_HALF) clk = ~clk;

  // AXI
  logic     [  AXI_ID_W-1:0]                  awid;
  logic     [AXI_ADDR_W-1:0]                  awaddr;
  logic     [           7:0]                  awlen;
  logic     [           2:0]                  awsize;
  logic     [           1:0]                  awburst;
  logic                                       awlock;
  logic     [           3:0]                  awcache;
  logic     [           2:0]                  awprot;
  logic     [           3:0]                  awqos;
  logic                                       awvalid;
  logic                                       awready;
  logic     [AXI_DATA_W-1:0]                  wdata;
  logic     [AXI_STRB_W-1:0]                  wstrb;
  logic                                       wlast;
  logic                                       wvalid;
  logic                                       wready;
  logic     [  AXI_ID_W-1:0]                  bid;
  logic     [           1:0]                  bresp;
  logic                                       bvalid;
  logic                                       bready;
  logic     [  AXI_ID_W-1:0]                  arid;
  logic     [AXI_ADDR_W-1:0]                  araddr;
  logic     [           7:0]                  arlen;
  logic     [           2:0]                  arsize;
  logic     [           1:0]                  arburst;
  logic                                       arlock;
  logic     [           3:0]                  arcache;
  logic     [           2:0]                  arprot;
  logic     [           3:0]                  arqos;
  logic                                       arvalid;
  logic                                       arready;
  logic     [  AXI_ID_W-1:0]                  rid;
  logic     [AXI_DATA_W-1:0]                  rdata;
  logic     [           1:0]                  rresp;
  logic                                       rlast;
  logic                                       ruser;
  logic                                       rvalid;
  logic                                       rready;

  // APB
  logic     [APB_ADDR_W-1:0]                  paddr;
  logic     [           2:0]                  pprot;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic     [          31:0]                  pwdata;
  logic     [           3:0]                  pstrb;
  logic                                       pready;
  logic     [          31:0]                  prdata;
  logic                                       pslverr;

  // PHY and base die
  row_cmd_t [    NUM_PC-1:0]                  phy_row_cmd;
  col_cmd_t [    NUM_PC-1:0]                  phy_col_cmd;
  logic     [    NUM_PC-1:0][    BURST_W-1:0] phy_wdata;
  logic     [    NUM_PC-1:0][BURST_BYTES-1:0] phy_wben;
  logic     [    NUM_PC-1:0][    BURST_W-1:0] phy_rdata;
  logic     [    NUM_PC-1:0]                  phy_rvalid;
  logic     [    NUM_PC-1:0]                  phy_par_err;
  logic     [    NUM_PC-1:0]                  phy_par_clear;
  logic                                       phy_init_done;
  logic                                       phy_upd_req = 1'b0;
  logic                                       phy_upd_ack;
  logic                                       ctl_upd_req;
  logic                                       ctl_upd_ack = 1'b0;
  logic     [    NUM_PC-1:0][            3:0] sb_data;
  logic     [    NUM_PC-1:0]                  sb_strobe;
  logic     [    NUM_PC-1:0]                  dev_busy;
  logic     [           1:0]                  temp_rate = 2'd0;
  logic                                       irq;

  bhm_top #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awlock_i (awlock),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awqos_i  (awqos),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arlock_i (arlock),
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arqos_i  (arqos),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_ruser_o  (ruser),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .apb_paddr_i    (paddr),
      .apb_pprot_i    (pprot),
      .apb_psel_i     (psel),
      .apb_penable_i  (penable),
      .apb_pwrite_i   (pwrite),
      .apb_pwdata_i   (pwdata),
      .apb_pstrb_i    (pstrb),
      .apb_pready_o   (pready),
      .apb_prdata_o   (prdata),
      .apb_pslverr_o  (pslverr),
      .phy_row_cmd_o  (phy_row_cmd),
      .phy_col_cmd_o  (phy_col_cmd),
      .phy_wdata_o    (phy_wdata),
      .phy_wben_o     (phy_wben),
      .phy_rdata_i    (phy_rdata),
      .phy_rvalid_i   (phy_rvalid),
      .phy_par_err_i  (phy_par_err),
      .phy_par_clear_o(phy_par_clear),
      .phy_init_done_i(phy_init_done),
      .phy_upd_req_i  (phy_upd_req),
      .phy_upd_ack_o  (phy_upd_ack),
      .ctl_upd_req_o  (ctl_upd_req),
      .ctl_upd_ack_i  (ctl_upd_ack),
      .sb_data_i      (sb_data),
      .sb_strobe_i    (sb_strobe),
      .dev_busy_i     (dev_busy),
      .temp_rate_i    (temp_rate),
      .irq_o          (irq)
  );

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_dev
    bhm_dev_model #(
        .NUM_BANKS(NUM_BANKS),
        .ROW_BITS (ROW_BITS),
        .PC       (pc)
    ) u_dev (
        .clk_i      (clk),
        .row_cmd_i  (phy_row_cmd[pc]),
        .col_cmd_i  (phy_col_cmd[pc]),
        .wdata_i    (phy_wdata[pc]),
        .wben_i     (phy_wben[pc]),
        .rdata_o    (phy_rdata[pc]),
        .rvalid_o   (phy_rvalid[pc]),
        .par_err_o  (phy_par_err[pc]),
        .par_clear_i(phy_par_clear[pc]),
        .busy_o     (dev_busy[pc]),
        .sb_data_o  (sb_data[pc]),
        .sb_strobe_o(sb_strobe[pc])
    );
  end

  bhm_axi_bfm u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_o   (awid),
      .awaddr_o (awaddr),
      .awlen_o  (awlen),
      .awsize_o (awsize),
      .awburst_o(awburst),
      .awlock_o (awlock),
      .awcache_o(awcache),
      .awprot_o (awprot),
      .awqos_o  (awqos),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .wlast_o  (wlast),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .arid_o   (arid),
      .araddr_o (araddr),
      .arlen_o  (arlen),
      .arsize_o (arsize),
      .arburst_o(arburst),
      .arlock_o (arlock),
      .arcache_o(arcache),
      .arprot_o (arprot),
      .arqos_o  (arqos),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .ruser_i  (ruser),
      .rvalid_i (rvalid),
      .rready_o (rready)
  );

  bhm_axi_checker u_axi_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awlock_i (awlock),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arlock_i (arlock),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .ruser_i  (ruser),
      .rvalid_i (rvalid),
      .rready_i (rready)
  );

  bhm_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_o  (paddr),
      .pprot_o  (pprot),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  bhm_apb_checker u_apb_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  cfg_map_t cfg_map;
  assign cfg_map = map_default(BANK_W, ROW_BITS);

  bhm_scoreboard #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_sb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cfg_map_i(cfg_map),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awlock_i (awlock),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arlock_i (arlock),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .ruser_i  (ruser),
      .rvalid_i (rvalid),
      .rready_i (rready)
  );

  // PHY port records
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_phy_check
    `BHM_ASSERT(RowParity, ^phy_row_cmd[pc] == 1'b0, clk, rst_n)
    `BHM_ASSERT(ColParity, ^phy_col_cmd[pc] == 1'b0, clk, rst_n)
    `BHM_ASSERT(NoForwardOnPort, phy_col_cmd[pc].op != COL_FWD, clk, rst_n)
    `BHM_ASSERT(NoColumn63, phy_col_cmd[pc].op != COL_NOP |-> phy_col_cmd[pc].col != 6'd63, clk,
                rst_n)
    `BHM_ASSERT(
        WriteDataOnlyWithWrite,
        !(phy_col_cmd[pc].op inside {COL_WR, COL_WRA}) |-> {phy_wdata[pc], phy_wben[pc]} == '0, clk,
        rst_n)
    `BHM_ASSERT_KNOWN(RecordsKnown, {phy_row_cmd[pc], phy_col_cmd[pc], phy_par_clear[pc]}, clk,
                      rst_n)

    PhyQuietInReset :
    assert property (@(posedge clk) !rst_n |-> phy_row_cmd[pc].op == ROW_NOP &&
        phy_col_cmd[pc].op == COL_NOP)
    else $error("%m: command issued during reset");
  end

  // cycle and throughput counters; check bursts are counted apart as well
  longint cycle;
  longint r_beats;
  longint r_lines_pc[NUM_PC];
  longint act_count[NUM_PC];
  longint rd_count[NUM_PC];
  longint wr_count[NUM_PC];
  longint rvalid_count[NUM_PC];
  longint check_rd_count[NUM_PC];
  longint check_wr_count[NUM_PC];
  longint data_wr_count[NUM_PC];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rvalid && rready) r_beats <= r_beats + 1;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_row_cmd[pc].op == ROW_ACT) act_count[pc] <= act_count[pc] + 1;
      if (phy_col_cmd[pc].op inside {COL_RD, COL_RDA}) rd_count[pc] <= rd_count[pc] + 1;
      if (phy_col_cmd[pc].op inside {COL_WR, COL_WRA}) wr_count[pc] <= wr_count[pc] + 1;
      if (phy_rvalid[pc]) rvalid_count[pc] <= rvalid_count[pc] + 1;
      if (is_check_column(int'(phy_col_cmd[pc].col))) begin
        if (phy_col_cmd[pc].op inside {COL_RD, COL_RDA})
          check_rd_count[pc] <= check_rd_count[pc] + 1;
        if (phy_col_cmd[pc].op inside {COL_WR, COL_WRA})
          check_wr_count[pc] <= check_wr_count[pc] + 1;
      end
      if (phy_col_cmd[pc].op inside {COL_WR, COL_WRA} && !is_check_column(
              int'(phy_col_cmd[pc].col)
          ) && phy_wben[pc] != '0)
        data_wr_count[pc] <= data_wr_count[pc] + 1;
    end
  end

  initial begin
    cycle   = 0;
    r_beats = 0;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      act_count[pc] = 0;
      rd_count[pc] = 0;
      wr_count[pc] = 0;
      rvalid_count[pc] = 0;
      check_rd_count[pc] = 0;
      check_wr_count[pc] = 0;
      data_wr_count[pc] = 0;
    end
  end

  // write lines accepted on W and not yet written on the PHY, full-line writes only
  longint write_backlog_max;
  longint write_backlog_cycle;

  always @(posedge clk) begin
    longint backlog;
    backlog = u_sb.lines_written - (wr_count[0] + wr_count[1] - check_wr_count[0] - check_wr_count[1]) / 2;
    if (backlog > write_backlog_max) begin
      write_backlog_max   <= backlog;
      write_backlog_cycle <= cycle;
    end
  end

  // command trace with +TRACE
  bit trace;
  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (arvalid && arready) $display("%0d AR id %h addr %h len %0d", cycle, arid, araddr, arlen);
      if (rvalid && rready) $display("%0d R id %h resp %0d ruser %0b", cycle, rid, rresp, ruser);
      if (awvalid && awready) $display("%0d AW id %h addr %h len %0d", cycle, awid, awaddr, awlen);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (phy_row_cmd[pc].op != ROW_NOP) begin
          $display("%0d pc%0d %s bank %0d row %0d", cycle, pc, phy_row_cmd[pc].op.name(),
                   phy_row_cmd[pc].bank, phy_row_cmd[pc].row);
        end
        if (phy_col_cmd[pc].op != COL_NOP) begin
          $display("%0d pc%0d %s bank %0d col %0d", cycle, pc, phy_col_cmd[pc].op.name(),
                   phy_col_cmd[pc].bank, phy_col_cmd[pc].col);
        end
      end
    end
  end

  // the PHY finishes training some cycles after every reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_init_done <= 1'b0;
    end else if (!phy_init_done) begin
      phy_init_done <= ($urandom_range(15) == 0);
    end
  end

  string test_name;
  int unsigned seed;

  // hang watchdog, restarted by every handshake and whenever nothing is open
  longint stall_start = 0;

  always @(posedge clk) begin
    if (!rst_n || u_sb.outstanding() + u_axi.pending() == 0 || (awvalid && awready) ||
        (wvalid && wready) || (bvalid && bready) || (arvalid && arready) || (rvalid && rready)) begin
      stall_start <= cycle;
    end else if (cycle - stall_start > HANG_CYCLES) begin
      $error("watchdog: no AXI progress for %0d cycles with %0d transactions open", HANG_CYCLES,
             u_sb.outstanding());
      $display("channels: aw %0b/%0b w %0b/%0b b %0b/%0b ar %0b/%0b r %0b/%0b, master queue %0d",
               awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready,
               u_axi.pending());
      for (int pc = 0; pc < NUM_PC; pc++) begin
        $display("pc%0d: %0d ACT, %0d RD, %0d WR, %0d read bursts returned", pc, act_count[pc],
                 rd_count[pc], wr_count[pc], rvalid_count[pc]);
      end
      u_sb.dump();
      u_sb.report();
      g_dev[0].u_dev.final_check();
      g_dev[1].u_dev.final_check();
      $display("device model: %0d violations",
               g_dev[0].u_dev.violations() + g_dev[1].u_dev.violations());
      $error("TEST %s FAILED", test_name);
      $finish;
    end
  end


  int failures = 0;

  function automatic void test_fail(string msg);
    failures++;
    $error("%s", msg);
  endfunction

`ifdef GATE_NETLIST
  // control outputs of the netlist, known at every edge once reset is released
  logic reset_seen = 1'b0;
  logic [NUM_PC-1:0][$bits(row_op_e)-1:0] row_ops;
  logic [NUM_PC-1:0][$bits(col_op_e)-1:0] col_ops;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_ops
    assign row_ops[pc] = phy_row_cmd[pc].op;
    assign col_ops[pc] = phy_col_cmd[pc].op;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && $isunknown(
            {
              awready,
              wready,
              bvalid,
              arready,
              rvalid,
              pready,
              row_ops,
              col_ops,
              phy_par_clear,
              phy_upd_ack,
              ctl_upd_req,
              irq
            }
        )) begin
      test_fail($sformatf("unknown control output at cycle %0d", cycle));
    end
  end
`endif

  // common steps
  task automatic apply_reset(int unsigned cycles);
    #($urandom_range(2000) * 1ps);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_idle(longint timeout = 200000);
    longint start;
    start = cycle;
    while ((u_axi.pending() != 0 || u_sb.outstanding() != 0) && cycle - start < timeout) begin
      @(posedge clk);
    end
    if (u_axi.pending() != 0 || u_sb.outstanding() != 0) begin
      test_fail($sformatf(
                "traffic did not drain in %0d cycles: %0d queued in the master, %0d open",
                timeout,
                u_axi.pending(),
                u_sb.outstanding()
                ));
    end
  endtask

  task automatic wait_init();
    while (!phy_init_done) @(posedge clk);
    wait_cycles(200);
  endtask

  function automatic logic [AXI_ADDR_W-1:0] line_addr(int unsigned pc, int unsigned bank,
                                                      int unsigned row, int unsigned slot);
    return {u_sb.u_mem.default_line(pc, bank, row, slot), 6'b0};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] random_line();
    return line_addr(
        $urandom_range(
            1
        ),
        $urandom_range(
            NUM_BANKS - 1
        ),
        $urandom_range(
            (1 << ROW_BITS) - 1
        ),
        $urandom_range(
            DATA_SLOTS - 1)
    );
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] hole_addr();
    return line_addr(
        $urandom_range(
            1
        ),
        $urandom_range(
            NUM_BANKS - 1
        ),
        $urandom_range(
            (1 << ROW_BITS) - 1
        ),
        $urandom_range(
            31, DATA_SLOTS)
    ) + AXI_ADDR_W'($urandom_range(
        63
    ));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] range_addr();
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned top;
    top = LINE_OFFSET_W + 6 + BANK_W + ROW_BITS;
    addr = AXI_ADDR_W'({$urandom(), $urandom()});
    addr[$urandom_range(AXI_ADDR_W-1, top)] = 1'b1;
    return addr;
  endfunction

  function automatic logic [AXI_ID_W-1:0] random_id(int unsigned ids);
    return AXI_ID_W'($urandom_range(ids - 1) * 977);
  endfunction

  task automatic set_device_timing(cfg_timing_t timing);
    g_dev[0].u_dev.set_timing(timing);
    g_dev[1].u_dev.set_timing(timing);
  endtask

  task automatic set_device_rate(logic [1:0] code);
    int unsigned rate;
    rate = (code == 2'd0) ? 1 : (code == 2'd1) ? 2 : 4;
    g_dev[0].u_dev.set_temp_rate(rate);
    g_dev[1].u_dev.set_temp_rate(rate);
  endtask

  function automatic void figure(string name, real value, string unit, string target);
    $display("FIGURE %s %0.1f %s target %s", name, value, unit, target);
  endfunction

  // parity reports and clear pulses
  int unsigned tb_par_lat = 4;
  longint par_report_count[NUM_PC];
  longint par_clear_count[NUM_PC];
  longint par_report_cycle[NUM_PC];
  longint par_recovery_max[NUM_PC];
  bit par_init_clear_seen[NUM_PC];
  bit par_report_open[NUM_PC];

  initial begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      par_report_count[pc] = 0;
      par_clear_count[pc]  = 0;
      par_recovery_max[pc] = 0;
    end
  end

  // every clear after the one of initialization answers a parity report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_init_clear_seen <= '{default: 1'b0};
      par_report_open     <= '{default: 1'b0};
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (phy_par_err[pc]) begin
          par_report_count[pc] <= par_report_count[pc] + 1;
          if (!par_report_open[pc]) par_report_cycle[pc] <= cycle;
          par_report_open[pc] <= 1'b1;
        end
        if (phy_par_clear[pc]) begin
          par_clear_count[pc] <= par_clear_count[pc] + 1;
          if (!par_init_clear_seen[pc]) begin
            par_init_clear_seen[pc] <= 1'b1;
          end else if (!par_report_open[pc] && !phy_par_err[pc]) begin
            test_fail($sformatf(
                      "pc%0d: parity clear at cycle %0d without a parity report", pc, cycle));
          end else begin
            if (cycle - par_report_cycle[pc] > par_recovery_max[pc]) begin
              par_recovery_max[pc] <= cycle - par_report_cycle[pc];
            end
            par_report_open[pc] <= 1'b0;
          end
        end
      end
    end
  end

  // update windows
  int unsigned tb_upd_max = POWER_DEFAULT.upd_window;
  longint tb_upd_ack_bound = 2000;
  longint upd_req_cycle;
  longint upd_ack_cycle;
  longint upd_ack_wait_max = 0;
  longint upd_ack_windows = 0;
  longint upd_ack_overruns = 0;
  longint upd_early_closes = 0;
  bit upd_req_fell = 1'b0;
  longint ctl_req_cycle;
  longint ctl_req_windows = 0;
  longint ctl_req_overruns = 0;
  longint ctl_req_rises[$];
  int unsigned ctl_ack_delay = 4;
  int unsigned ctl_ack_hold = 20;
  bit ctl_ack_silent = 1'b0;
  bit ctl_ack_rose = 1'b0;
  bit ctl_ack_done = 1'b0;
  longint last_command[NUM_PC];
  logic phy_upd_ack_q = 1'b0;
  bit upd_waiting = 1'b0;
  int unsigned upd_req_low = 0;

  // the acknowledgement may trail the falling request by a synchronizer
  localparam int unsigned UPD_ACK_FALL = 4;

  // A window may close early only because refresh turned urgent, and a refresh must then reach
  // the pins before the owed count can pass its limit. The bound is the urgency lead and one
  // per-bank interval at 1X.
  longint tb_upd_refresh_bound = 16 + longint'(TIMING_DEFAULT.trefi / NUM_BANKS);
  longint upd_close_cycle = -1;
  longint upd_close_refreshes;
  longint upd_refreshes = 0;

  function automatic void early_close(string window);
    upd_early_closes++;
    upd_close_cycle = cycle;
    upd_close_refreshes = upd_refreshes;
    $display("%s closed early at cycle %0d", window, cycle);
  endfunction
  logic phy_upd_req_q = 1'b0;
  logic ctl_upd_req_q = 1'b0;

  initial begin
    for (int pc = 0; pc < NUM_PC; pc++) last_command[pc] = -(longint'(1) << 40);
  end

  // a window opens only with nothing in flight on either lane
  function automatic void check_drained(string window);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (cycle - last_command[pc] < longint'(tb_par_lat)) begin
        test_fail($sformatf(
                  "%s opened at cycle %0d, %0d cycles after a command on pc%0d, before its parity report",
                  window,
                  cycle,
                  cycle - last_command[pc],
                  pc
                  ));
      end
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (pc == 0 ? g_dev[0].u_dev.reads_in_flight() : g_dev[1].u_dev.reads_in_flight()) begin
        test_fail(
            $sformatf(
            "%s opened at cycle %0d with a read burst of pc%0d still to return", window, cycle, pc
            ));
      end
      if (pc == 0 ? g_dev[0].u_dev.write_in_flight() : g_dev[1].u_dev.write_in_flight()) begin
        test_fail(
            $sformatf(
            "%s opened at cycle %0d with a write burst of pc%0d on the pins", window, cycle, pc));
      end
    end
    if (g_dev[0].u_dev.ignoring_commands() || g_dev[1].u_dev.ignoring_commands()) begin
      test_fail($sformatf("%s opened at cycle %0d while a device ignores commands", window, cycle));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_upd_ack_q <= 1'b0;
      phy_upd_req_q <= 1'b0;
      ctl_upd_req_q <= 1'b0;
      upd_waiting   <= 1'b0;
    end else begin
      phy_upd_ack_q <= phy_upd_ack;
      phy_upd_req_q <= phy_upd_req;
      ctl_upd_req_q <= ctl_upd_req;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (phy_row_cmd[pc].op != ROW_NOP || phy_col_cmd[pc].op != COL_NOP)
          last_command[pc] <= cycle;
        if (phy_row_cmd[pc].op inside {ROW_REF, ROW_REFPB}) upd_refreshes++;
      end
      if (upd_close_cycle >= 0 && upd_refreshes > upd_close_refreshes) upd_close_cycle = -1;
      if (upd_close_cycle >= 0 && cycle - upd_close_cycle > tb_upd_refresh_bound) begin
        test_fail($sformatf(
                  "no refresh within %0d cycles of the update window that closed early at cycle %0d",
                  tb_upd_refresh_bound,
                  upd_close_cycle
                  ));
        upd_close_cycle = -1;
      end

      // PHY-initiated window
      if (phy_upd_req && !phy_upd_req_q) upd_req_cycle <= cycle;
      if (phy_upd_ack && !phy_upd_ack_q) begin
        upd_ack_cycle   <= cycle;
        upd_ack_windows <= upd_ack_windows + 1;
        if (!phy_upd_req)
          test_fail($sformatf("phy_upd_ack_o rose at cycle %0d without a request", cycle));
        if (cycle - upd_req_cycle > upd_ack_wait_max) upd_ack_wait_max <= cycle - upd_req_cycle;
        check_drained("PHY update window");
      end
      if (phy_upd_req && !phy_upd_req_q) upd_waiting <= 1'b1;
      if (phy_upd_ack && !phy_upd_ack_q) upd_req_fell <= 1'b0;
      else if (phy_upd_ack && !phy_upd_req) upd_req_fell <= 1'b1;
      if (phy_upd_ack || !phy_upd_req) upd_waiting <= 1'b0;
      if (upd_waiting && !phy_upd_ack && cycle - upd_req_cycle == tb_upd_ack_bound) begin
        test_fail($sformatf(
                  "PHY update request of cycle %0d not acknowledged in %0d cycles",
                  upd_req_cycle,
                  tb_upd_ack_bound
                  ));
      end
      if (phy_upd_ack && cycle - upd_ack_cycle == longint'(tb_upd_max) + 1) begin
        test_fail($sformatf(
                  "phy_upd_ack_o held past UPD_WINDOW.MAX (%0d cycles) from cycle %0d",
                  tb_upd_max,
                  upd_ack_cycle
                  ));
      end
      if (!phy_upd_ack && phy_upd_ack_q && phy_upd_req && !upd_req_fell) begin
        upd_ack_overruns <= upd_ack_overruns + 1;
        if (cycle - upd_ack_cycle < tb_upd_max) early_close("PHY update window");
      end
      if (phy_upd_req) upd_req_low <= 0;
      else upd_req_low <= upd_req_low + 1;
      if (phy_upd_ack && upd_req_low == UPD_ACK_FALL) begin
        test_fail($sformatf(
                  "phy_upd_ack_o still high at cycle %0d, %0d cycles after the request fell",
                  cycle,
                  UPD_ACK_FALL
                  ));
      end

      // controller-initiated window
      if (ctl_upd_req && !ctl_upd_req_q) begin
        ctl_req_cycle   <= cycle;
        ctl_req_windows <= ctl_req_windows + 1;
        ctl_req_rises.push_back(cycle);
        check_drained("controller update window");
      end
      if (ctl_upd_req && cycle - ctl_req_cycle == longint'(tb_upd_max) + 1) begin
        test_fail($sformatf(
                  "ctl_upd_req_o held past UPD_WINDOW.MAX (%0d cycles) from cycle %0d",
                  tb_upd_max,
                  ctl_req_cycle
                  ));
      end
      if (!ctl_upd_req && ctl_upd_req_q && !ctl_ack_done) begin
        ctl_req_overruns <= ctl_req_overruns + 1;
        if (cycle - ctl_req_cycle < longint'(tb_upd_max)) early_close("controller update window");
      end

      // nothing reaches the pins inside a window
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if ((phy_upd_ack || ctl_upd_req) &&
            (phy_row_cmd[pc].op != ROW_NOP || phy_col_cmd[pc].op != COL_NOP)) begin
          test_fail($sformatf(
                    "pc%0d: %s issued at cycle %0d inside an update window",
                    pc,
                    phy_row_cmd[pc].op != ROW_NOP ? phy_row_cmd[pc].op.name() : phy_col_cmd[pc].op.name(),
                    cycle
                    ));
        end
      end
    end
  end

  // controller-update responder: acknowledges after a delay and holds for a while
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && ctl_upd_req && !ctl_upd_ack) begin
        ctl_ack_rose = 1'b0;
        ctl_ack_done = 1'b0;
        if (!ctl_ack_silent) begin
          repeat (ctl_ack_delay) @(posedge clk);
          ctl_upd_ack <= 1'b1;
          ctl_ack_rose = 1'b1;
          repeat (ctl_ack_hold) @(posedge clk);
          ctl_upd_ack <= 1'b0;
          @(posedge clk);
          ctl_ack_done = 1'b1;
        end
        while (ctl_upd_req && rst_n) @(posedge clk);
      end
    end
  end

  // PHY update: request, wait for the window, hold it, release
  task automatic phy_update(int unsigned hold, output longint wait_cycles_seen,
                            output longint window_cycles);
    longint start;
    phy_upd_req <= 1'b1;
    @(posedge clk);
    start = cycle;
    while (!phy_upd_ack && cycle - start < tb_upd_ack_bound + 10) @(posedge clk);
    wait_cycles_seen = cycle - start;
    if (!phy_upd_ack) begin
      phy_upd_req <= 1'b0;
      window_cycles = 0;
      return;
    end
    start = cycle;
    while (phy_upd_ack && cycle - start < hold) @(posedge clk);
    window_cycles = cycle - start;
    phy_upd_req <= 1'b0;
    @(posedge clk);
  endtask

  // power states entered on the pins
  longint pde_count[NUM_PC];
  longint sre_count[NUM_PC];
  longint pdx_count[NUM_PC];
  longint srx_count[NUM_PC];
  longint last_power_entry[NUM_PC];
  longint last_pde[NUM_PC];
  longint last_sre[NUM_PC];

  initial begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pde_count[pc] = 0;
      sre_count[pc] = 0;
      pdx_count[pc] = 0;
      srx_count[pc] = 0;
      last_power_entry[pc] = -1;
      last_pde[pc] = -1;
      last_sre[pc] = -1;
    end
  end

  // the device model flags every command it executes in a low-power state
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_power_check
    always @(posedge clk) begin
      if (rst_n) begin
        case (phy_row_cmd[pc].op)
          ROW_PDE: pde_count[pc] <= pde_count[pc] + 1;
          ROW_SRE: sre_count[pc] <= sre_count[pc] + 1;
          ROW_PDX: pdx_count[pc] <= pdx_count[pc] + 1;
          ROW_SRX: srx_count[pc] <= srx_count[pc] + 1;
          default: ;
        endcase
        if (phy_row_cmd[pc].op inside {ROW_PDE, ROW_SRE}) last_power_entry[pc] <= cycle;
        if (phy_row_cmd[pc].op == ROW_PDE) last_pde[pc] <= cycle;
        if (phy_row_cmd[pc].op == ROW_SRE) last_sre[pc] <= cycle;
      end
    end
  end

  // scoreboard key of a location under the reset map
  function automatic longint unsigned line_key(int unsigned pc, int unsigned bank, int unsigned row,
                                               int unsigned slot);
    longint unsigned key;
    void'(u_sb.u_mem.decode(cfg_map, u_sb.u_mem.default_line(pc, bank, row, slot), key));
    return key;
  endfunction

  // bit flips at a word of a line: data bits 0 to 63, or check bits 0 to 7; a second bit below
  // zero makes a single flip
  // rows whose stored data a test flipped on purpose
  bit flipped_rows[longint unsigned];

  function automatic longint unsigned row_id(int unsigned pc, int unsigned bank, int unsigned row);
    return (longint'(pc) << 40) | (longint'(bank) << 20) | longint'(row);
  endfunction

  task automatic flip_burst(int unsigned pc, int unsigned bank, int unsigned row, int unsigned col,
                            logic [BURST_W-1:0] mask, bit sticky);
    if (sticky) flipped_rows[row_id(pc, bank, row)] = 1'b1;
    if (trace) begin
      $display("%0d pc%0d %s flip bank %0d row %0d col %0d mask %h", cycle, pc,
               sticky ? "sticky" : "transient", bank, row, col, mask);
    end
    if (pc == 0) begin
      if (sticky) g_dev[0].u_dev.flip_sticky(bank, row, col, mask);
      else g_dev[0].u_dev.flip_transient(bank, row, col, mask);
    end else begin
      if (sticky) g_dev[1].u_dev.flip_sticky(bank, row, col, mask);
      else g_dev[1].u_dev.flip_transient(bank, row, col, mask);
    end
  endtask

  task automatic flip_data(int unsigned pc, int unsigned bank, int unsigned row, int unsigned slot,
                           int unsigned word, int first_bit, int second_bit, bit sticky);
    logic [BURST_W-1:0] mask;
    mask = '0;
    mask[64*(word%4)+first_bit] = 1'b1;
    if (second_bit >= 0) mask[64*(word%4)+second_bit] = 1'b1;
    flip_burst(pc, bank, row, 2 * slot + word / 4, mask, sticky);
  endtask

  task automatic flip_check(int unsigned pc, int unsigned bank, int unsigned row, int unsigned slot,
                            int unsigned word, int first_bit, int second_bit, bit sticky);
    logic [BURST_W-1:0] mask;
    mask = '0;
    mask[8*check_byte_of(slot, word)+first_bit] = 1'b1;
    if (second_bit >= 0) mask[8*check_byte_of(slot, word)+second_bit] = 1'b1;
    flip_burst(pc, bank, row, check_column_of(slot), mask, sticky);
  endtask

  function automatic int unsigned transient_flips_applied();
    return g_dev[0].u_dev.transient_flips_applied() + g_dev[1].u_dev.transient_flips_applied();
  endfunction

  function automatic int unsigned transient_flips_pending();
    return g_dev[0].u_dev.transient_flips_pending() + g_dev[1].u_dev.transient_flips_pending();
  endfunction

  function automatic logic [BURST_W-1:0] peek_device(int unsigned pc, int unsigned bank,
                                                     int unsigned row, int unsigned col);
    return pc == 0 ? g_dev[0].u_dev.peek_burst(bank, row, col) :
        g_dev[1].u_dev.peek_burst(bank, row, col);
  endfunction

  function automatic logic [LINE_W-1:0] peek_device_line(int unsigned pc, int unsigned bank,
                                                         int unsigned row, int unsigned slot);
    return {peek_device(pc, bank, row, 2 * slot + 1), peek_device(pc, bank, row, 2 * slot)};
  endfunction

  // check bytes of a line as the device holds them
  function automatic logic [63:0] peek_device_checks(int unsigned pc, int unsigned bank,
                                                     int unsigned row, int unsigned slot);
    logic [BURST_W-1:0] burst;
    burst = peek_device(pc, bank, row, check_column_of(slot));
    return burst[64*(slot%4)+:64];
  endfunction

  // a line and its check bytes loaded behind the controller into a row it has not cached
  task automatic preload_line(int unsigned pc, int unsigned bank, int unsigned row,
                              int unsigned slot, logic [LINE_W-1:0] data);
    if (pc == 0) begin
      g_dev[0].u_dev.poke_burst(bank, row, 2 * slot, data[BURST_W-1:0]);
      g_dev[0].u_dev.poke_burst(bank, row, 2 * slot + 1, data[LINE_W-1:BURST_W]);
    end else begin
      g_dev[1].u_dev.poke_burst(bank, row, 2 * slot, data[BURST_W-1:0]);
      g_dev[1].u_dev.poke_burst(bank, row, 2 * slot + 1, data[LINE_W-1:BURST_W]);
    end
    u_sb.u_mem.preload(line_key(pc, bank, row, slot), data);
  endtask

  `include "bhm_top_tests.svh"
  `include "bhm_replay_tests.svh"
  `include "bhm_power_tests.svh"
  `include "bhm_power_race_tests.svh"
  `include "bhm_retention_tests.svh"
  `include "bhm_ecc_tests.svh"
  `include "bhm_corner_tests.svh"
  `include "bhm_coverage_tests.svh"
  `include "bhm_hold_tests.svh"
  `include "bhm_flow_tests.svh"
  `include "bhm_pipe_tests.svh"
  `include "bhm_init_tests.svh"
  `include "bhm_refresh_power_tests.svh"

  // every word the model holds as clean is a code word on the device once the check bursts are
  // written back; rows flipped by a test and channels whose rows decayed are left out, and a design
  // that writes no check burst is not checked
  task automatic check_device_codes();
    longint unsigned keys[$];
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] known;
    logic [7:0] ue;
    logic [7:0] unknown;
    logic [LINE_W-1:0] device;
    logic [63:0] checks;
    int unsigned pc;
    int unsigned bank;
    int unsigned row;
    int unsigned slot;
    int unsigned lines;
    int unsigned bad;
    if (check_wr_count[0] + check_wr_count[1] == 0) return;
    wait_cycles(2000);
    u_sb.u_mem.line_keys(keys);
    lines = 0;
    bad   = 0;
    foreach (keys[i]) begin
      u_sb.u_mem.split_key(keys[i], pc, bank, row, slot);
      if (slot >= DATA_SLOTS || flipped_rows.exists(row_id(pc, bank, row))) continue;
      if ((pc == 0 ? g_dev[0].u_dev.retention_violations() :
           g_dev[1].u_dev.retention_violations()) != 0)
        continue;
      u_sb.u_mem.fold(keys[i], u_sb.oldest_ar());
      u_sb.u_mem.newest(keys[i], data, known, ue, unknown);
      device = peek_device_line(pc, bank, row, slot);
      checks = peek_device_checks(pc, bank, row, slot);
      lines++;
      for (int w = 0; w < 8; w++) begin
        if (ue[w] || unknown[w] || checks[w*8+:8] === hsiao_encode(device[w*64+:64])) continue;
        bad++;
        if (bad <= 10) begin
          test_fail($sformatf(
                    "device: pc%0d bank %0d row %0d slot %0d word %0d check byte %02h, the data needs %02h",
                    pc,
                    bank,
                    row,
                    slot,
                    w,
                    checks[w*8+:8],
                    hsiao_encode(
                        device[w*64+:64]
                    )
                    ));
        end
      end
    end
    $display("device: %0d lines checked for code words, %0d words wrong", lines, bad);
  endtask

  // closing checks
  task automatic finish_test();
    int unsigned device_violations;
    wait_idle();
    wait_cycles(100);
    check_device_codes();
    u_sb.final_check();
    u_sb.report();
    g_dev[0].u_dev.final_check();
    g_dev[1].u_dev.final_check();
    device_violations = g_dev[0].u_dev.violations() + g_dev[1].u_dev.violations();
    if (device_violations != 0) $error("device model reports %0d violations", device_violations);
    if (u_sb.errors != 0 || device_violations != 0 || failures != 0) begin
      $error("TEST %s FAILED", test_name);
    end else begin
      $display("TEST %s PASSED", test_name);
    end
    $finish;
  endtask

  string test_randstate;

  function automatic void test_random_start();
    process::self().set_randstate(test_randstate);
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("tb_top: test %s NUM_BANKS %0d ROW_BITS %0d QUEUE_DEPTH %0d", test_name, NUM_BANKS,
             ROW_BITS, QUEUE_DEPTH);
    // a zero delay lets every flop reach its event control first, so the reset edge is seen
    #0;
    rst_n = 1'b0;
    set_device_timing(TIMING_DEFAULT);
    g_dev[0].u_dev.set_unwritten_zero(1'b1);
    g_dev[1].u_dev.set_unwritten_zero(1'b1);
    apply_reset(10);

    // Each test of the run_*_test lists is called in a fork of its own, so that Verilator builds it
    // as a separate coroutine. Inlined into this block, the whole suite became one C++ function
    // that took the compiler most of an hour. The fork starts from this block's random state, so
    // a test draws the same stimulus as when it ran here.
    test_randstate = process::self().get_randstate();
`ifdef TB_TOP_VERILATOR_ROWS
    // only the tests of the rows that CI runs in Verilator, which leaves out every test
    // never called, so that this build compiles in less than half the time
    case (test_name)
      // verilog_format: off
      "smoke": fork begin test_random_start(); test_smoke(); end join
      "upd_deadline": fork begin test_random_start(); test_upd_deadline(); end join
      // verilog_format: on
      default: test_fail($sformatf("test %s is not in this build", test_name));
    endcase
`else
    begin
      bit found;
      run_retention_test(test_name, found);
      if (!found) run_ecc_test(test_name, found);
      if (!found) run_corner_test(test_name, found);
      if (!found) run_coverage_test(test_name, found);
      if (!found) run_hold_test(test_name, found);
      if (!found) run_flow_test(test_name, found);
      if (!found) run_pipe_test(test_name, found);
      if (!found) run_init_test(test_name, found);
      if (!found) run_refresh_power_test(test_name, found);
      if (!found) run_test(test_name);
    end
`endif
    finish_test();
  end

endmodule
