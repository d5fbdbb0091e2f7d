`include "bhm_assert.svh"

module tb_phy_port;
  import bhm_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // choice to port, and last burst choice to line out beyond RL
  localparam int PORT_LAT = 3;
  localparam int LINE_LAT = 5;
  localparam int RL_MAX = 16;
  localparam int RL_DEEP = 40;
  localparam int SLOTS = WDB_DEPTH;
  localparam int MAX_LIVE_WRITES = 8;
  localparam int PAR_COUNT_MAX = 65535;

  typedef struct packed {
    int                     cycle;
    row_cmd_t               row;
    col_cmd_t               col;
    logic [BURST_W-1:0]     wdata;
    logic [BURST_BYTES-1:0] wben;
  } port_exp_t;

  typedef struct packed {
    int                   choice;
    int                   rl;
    logic [ROB_IDX_W-1:0] rob_idx;
    logic [QIDX_W-1:0]    qidx;
    logic [LINE_W-1:0]    data;
  } line_exp_t;

  typedef struct packed {
    int                 cycle;
    logic [BURST_W-1:0] data;
  } dev_ret_t;

  typedef struct packed {
    int                   cycle;
    logic [WDB_IDX_W-1:0] slot;
  } free_exp_t;

  typedef struct packed {
    logic [WDB_IDX_W-1:0] slot;
    logic [1:0]           todo;
  } wr_entry_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1.25 clk_i = ~clk_i;

  // dut ports
  logic       [            3:0] par_lat_i;
  row_cmd_t                     row_cmd_i;
  col_issue_t                   col_issue_i;
  logic                         wdb_rd_en_o;
  logic       [  WDB_IDX_W-1:0] wdb_rd_idx_o;
  logic                         wdb_rd_half_o;
  logic       [    BURST_W-1:0] wdb_rd_data_i;
  logic       [BURST_BYTES-1:0] wdb_rd_ben_i;
  logic                         wdb_free_valid_o;
  logic       [  WDB_IDX_W-1:0] wdb_free_idx_o;
  logic                         rd_credit_ok_o;
  logic                         fwd_credit_ok_o;
  logic                         rd_done_valid_o;
  logic       [     QIDX_W-1:0] rd_done_qidx_o;
  logic                         rob_line_valid_o;
  rob_line_t                    rob_line_o;
  row_cmd_t                     phy_row_cmd_o;
  col_cmd_t                     phy_col_cmd_o;
  logic       [    BURST_W-1:0] phy_wdata_o;
  logic       [BURST_BYTES-1:0] phy_wben_o;
  logic       [    BURST_W-1:0] phy_rdata_i;
  logic                         phy_rvalid_i;
  logic                         phy_par_err_i;
  logic                         par_clear_i;
  logic                         phy_par_clear_o;
  logic                         par_err_event_o;
  pc_stats_t                    stats_o;

  bhm_phy_port dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .par_lat_i       (par_lat_i),
      .row_cmd_i       (row_cmd_i),
      .col_issue_i     (col_issue_i),
      .wdb_rd_en_o     (wdb_rd_en_o),
      .wdb_rd_idx_o    (wdb_rd_idx_o),
      .wdb_rd_half_o   (wdb_rd_half_o),
      .wdb_rd_data_i   (wdb_rd_data_i),
      .wdb_rd_ben_i    (wdb_rd_ben_i),
      .wdb_free_valid_o(wdb_free_valid_o),
      .wdb_free_idx_o  (wdb_free_idx_o),
      .rd_credit_ok_o  (rd_credit_ok_o),
      .fwd_credit_ok_o (fwd_credit_ok_o),
      .rd_done_valid_o (rd_done_valid_o),
      .rd_done_qidx_o  (rd_done_qidx_o),
      .rob_line_valid_o(rob_line_valid_o),
      .rob_line_o      (rob_line_o),
      .phy_row_cmd_o   (phy_row_cmd_o),
      .phy_col_cmd_o   (phy_col_cmd_o),
      .phy_wdata_o     (phy_wdata_o),
      .phy_wben_o      (phy_wben_o),
      .phy_rdata_i     (phy_rdata_i),
      .phy_rvalid_i    (phy_rvalid_i),
      .phy_par_err_i   (phy_par_err_i),
      .par_clear_i     (par_clear_i),
      .phy_par_clear_o (phy_par_clear_o),
      .par_err_event_o (par_err_event_o),
      .stats_o         (stats_o)
  );

  // test state
  int                          cyc = 0;
  int                          errors = 0;
  int                          rl;

  // stimulus mix in percent
  int                          p_line;
  int                          p_write;
  int                          p_fwd;
  int                          p_par_err;
  bit                          check_rd_credit;

  // write buffer model
  logic      [    BURST_W-1:0] wdb_data_mem     [SLOTS] [2];
  logic      [BURST_BYTES-1:0] wdb_ben_mem      [SLOTS] [2];
  bit                          slot_busy        [SLOTS];
  wr_entry_t                   wr_live          [    $];
  free_exp_t                   free_q           [    $];

  // read lines
  bit                          line_open;
  bit                          line_first_fwd;
  logic                        line_second_half;
  logic      [  ROB_IDX_W-1:0] line_rob_idx;
  logic      [     QIDX_W-1:0] line_qidx;
  logic      [    BURST_W-1:0] line_first_data;
  logic      [  ROB_IDX_W-1:0] next_rob_idx;

  port_exp_t                   port_q           [    $];
  line_exp_t                   line_q           [    $];
  dev_ret_t                    dev_q            [    $];
  logic      [    BURST_W-1:0] dev_data_q       [    $];

  // reference counts
  longint                      act_model;
  longint                      rd_model;
  longint                      wr_model;
  longint                      par_model;
  longint                      stray_model;

  // figures
  int                          read_bursts;
  int                          lines_seen;
  int                          fwd_bursts;
  int                          write_bursts;
  int                          frees_seen;
  int                          rd_credit_low;
  int                          fwd_credit_low;
  int                          max_line_lat;

  function automatic logic [BURST_W-1:0] rand_burst();
    logic [BURST_W-1:0] value;
    for (int i = 0; i < BURST_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [BURST_BYTES-1:0] rand_ben();
    return $urandom();
  endfunction

  function automatic void fill_slot(int slot);
    for (int h = 0; h < 2; h++) begin
      wdb_data_mem[slot][h] = rand_burst();
      wdb_ben_mem[slot][h]  = rand_ben();
    end
  endfunction

  function automatic logic ref_row_par(row_cmd_t cmd);
    logic p;
    p = 1'b0;
    for (int i = 1; i < $bits(row_cmd_t); i++) p ^= cmd[i];
    return p;
  endfunction

  function automatic logic ref_col_par(col_cmd_t cmd);
    logic p;
    p = 1'b0;
    for (int i = 1; i < $bits(col_cmd_t); i++) p ^= cmd[i];
    return p;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endfunction

  function automatic void reset_models();
    wr_live.delete();
    free_q.delete();
    port_q.delete();
    line_q.delete();
    dev_q.delete();
    dev_data_q.delete();
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      fill_slot(s);
    end
    line_open    = 1'b0;
    next_rob_idx = '0;
    act_model    = 0;
    rd_model     = 0;
    wr_model     = 0;
    par_model    = 0;
    stray_model  = 0;
  endfunction

  // write buffer, one-cycle registered read
  always @(posedge clk_i) begin
    if (wdb_rd_en_o) begin
      wdb_rd_data_i <= wdb_data_mem[wdb_rd_idx_o][wdb_rd_half_o];
      wdb_rd_ben_i  <= wdb_ben_mem[wdb_rd_idx_o][wdb_rd_half_o];
    end else begin
      wdb_rd_data_i <= rand_burst();
      wdb_rd_ben_i  <= rand_ben();
    end
  end

  always @(posedge clk_i) cyc <= cyc + 1;

  // cycle watchdog: a passing run takes about 105,000 cycles
  localparam int WATCHDOG_CYCLES = 1_000_000;

  always @(posedge clk_i) begin
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cyc);
  end

  `BHM_ASSERT(FreeIndexKnown, wdb_free_valid_o |-> !$isunknown(wdb_free_idx_o))
  `BHM_ASSERT(LineKnown, rob_line_valid_o |-> !$isunknown(rob_line_o))

  // port checks
  task automatic check_port();
    port_exp_t exp;
    if (^phy_row_cmd_o !== 1'b0) fail("row record parity");
    if (^phy_col_cmd_o !== 1'b0) fail("column record parity");
    if (port_q.size() == 0 || port_q[0].cycle + PORT_LAT != cyc) begin
      if (phy_row_cmd_o.op != ROW_NOP || phy_col_cmd_o.op != COL_NOP)
        fail("record without a command");
      return;
    end
    exp = port_q.pop_front();
    if (exp.row.op == ROW_NOP) begin
      if (phy_row_cmd_o.op != ROW_NOP) fail("row NOP expected");
    end else if (phy_row_cmd_o !== exp.row) begin
      fail($sformatf("row record %h, expected %h", phy_row_cmd_o, exp.row));
    end
    if (exp.col.op == COL_NOP) begin
      if (phy_col_cmd_o.op != COL_NOP) fail("column NOP expected");
    end else if (phy_col_cmd_o !== exp.col) begin
      fail($sformatf("column record %h, expected %h", phy_col_cmd_o, exp.col));
    end
    if (phy_wdata_o !== exp.wdata) fail("write data");
    if (phy_wben_o !== exp.wben) fail("write byte enables");

    // device read return
    if (phy_col_cmd_o.op inside {COL_RD, COL_RDA}) begin
      dev_ret_t ret;
      if (dev_data_q.size() == 0) begin
        fail("device read without a model burst");
      end else begin
        ret.cycle = cyc + rl;
        ret.data  = dev_data_q.pop_front();
        dev_q.push_back(ret);
      end
    end
  endtask

  task automatic check_lines();
    if (rd_done_valid_o !== rob_line_valid_o) fail("read done and line valid differ");
    if (rob_line_valid_o) begin
      line_exp_t exp;
      lines_seen++;
      if (line_q.size() == 0) begin
        fail("line without a read");
      end else begin
        exp = line_q.pop_front();
        if (rob_line_o.rob_idx != exp.rob_idx) fail("line reorder index");
        if (rob_line_o.poison !== 1'b0) fail("line poison");
        if (rob_line_o.data !== exp.data) fail("line data");
        if (rd_done_qidx_o != exp.qidx) fail("read done queue index");
        if (cyc > exp.choice + exp.rl + LINE_LAT) fail("line late");
        if (cyc - exp.choice - exp.rl > max_line_lat) max_line_lat = cyc - exp.choice - exp.rl;
      end
    end
    if (line_q.size() != 0 && cyc > line_q[0].choice + line_q[0].rl + LINE_LAT) begin
      fail("line missing");
      void'(line_q.pop_front());
    end
  endtask

  task automatic check_free();
    if (!wdb_free_valid_o) return;
    frees_seen++;
    if (free_q.size() == 0) begin
      fail("slot freed without a last write");
      return;
    end
    if (wdb_free_idx_o != free_q[0].slot) fail("slot freed out of order");
    if (cyc <= free_q[0].cycle || cyc > free_q[0].cycle + PORT_LAT) fail("slot free timing");
    // the slot is refilled at once, so a late buffer read shows up as bad data
    fill_slot(int'(free_q[0].slot));
    slot_busy[free_q[0].slot] = 1'b0;
    void'(free_q.pop_front());
  endtask

  // the inputs still hold the values driven one cycle earlier
  task automatic check_parity_status();
    if (par_err_event_o !== phy_par_err_i) fail("parity error event");
    if (phy_par_clear_o !== par_clear_i) fail("parity clear pulse");
  endtask

  task automatic drive_device();
    phy_rvalid_i = 1'b0;
    phy_rdata_i  = rand_burst();
    if (dev_q.size() != 0 && dev_q[0].cycle == cyc) begin
      dev_ret_t ret;
      ret          = dev_q.pop_front();
      phy_rvalid_i = 1'b1;
      phy_rdata_i  = ret.data;
    end
  endtask

  // stimulus
  function automatic int pick_live_write();
    if (wr_live.size() == 0) return -1;
    return $urandom_range(wr_live.size() - 1);
  endfunction

  task automatic choose_read_burst(output col_issue_t col, output bit issued);
    bit                 want_fwd;
    bit                 fwd_ok;
    int                 entry;
    logic               half;
    logic [BURST_W-1:0] data;
    issued   = 1'b0;
    col      = '0;
    half     = line_open ? line_second_half : ($urandom_range(99) < 80 ? 1'b0 : 1'b1);
    entry    = pick_live_write();
    want_fwd = (entry >= 0) && ($urandom_range(99) < p_fwd);
    // a forwarded second half rides on the credit taken by a forwarded first half
    fwd_ok   = fwd_credit_ok_o || (line_open && line_first_fwd);
    if (want_fwd && !fwd_ok) want_fwd = 1'b0;
    if (!want_fwd && !rd_credit_ok_o) begin
      if (check_rd_credit) fail("read credit low at RL within the sizing");
      rd_credit_low++;
      return;
    end
    if (!line_open) begin
      line_rob_idx = next_rob_idx;
      next_rob_idx = next_rob_idx + 1'b1;
      line_qidx    = $urandom();
    end
    col.qidx    = line_qidx;
    col.rob_idx = line_rob_idx;
    col.half    = half;
    col.bank    = $urandom();
    col.col     = $urandom();
    col.last    = $urandom();
    if (want_fwd) begin
      col.op      = COL_FWD;
      col.wdb_idx = wr_live[entry].slot;
      data        = wdb_data_mem[wr_live[entry].slot][half];
      fwd_bursts++;
    end else begin
      col.op      = ($urandom_range(1) == 0) ? COL_RD : COL_RDA;
      col.wdb_idx = $urandom();
      data        = rand_burst();
      dev_data_q.push_back(data);
      rd_model++;
    end
    read_bursts++;
    issued = 1'b1;
    if (!line_open) begin
      line_open        = 1'b1;
      line_first_fwd   = want_fwd;
      line_second_half = !half;
      line_first_data  = data;
    end else begin
      line_exp_t exp;
      line_open   = 1'b0;
      exp.choice  = cyc;
      exp.rl      = rl;
      exp.rob_idx = line_rob_idx;
      exp.qidx    = line_qidx;
      exp.data    = half ? {data, line_first_data} : {line_first_data, data};
      line_q.push_back(exp);
    end
  endtask

  task automatic choose_write_burst(output col_issue_t col, output bit issued);
    int   entry;
    logic half;
    issued = 1'b0;
    col    = '0;
    if (wr_live.size() < MAX_LIVE_WRITES && $urandom_range(3) == 0) begin
      int        slot;
      wr_entry_t fresh;
      slot = $urandom_range(SLOTS - 1);
      if (!slot_busy[slot]) begin
        slot_busy[slot] = 1'b1;
        fresh.slot      = WDB_IDX_W'(slot);
        case ($urandom_range(
            9
        ))
          0: fresh.todo = 2'b01;
          1: fresh.todo = 2'b10;
          default: fresh.todo = 2'b11;
        endcase
        wr_live.push_back(fresh);
      end
    end
    entry = pick_live_write();
    if (entry < 0) return;
    half = wr_live[entry].todo[0] ? 1'b0 : 1'b1;
    if (wr_live[entry].todo == 2'b11 && $urandom_range(4) == 0) half = 1'b1;
    wr_live[entry].todo[half] = 1'b0;
    col.op                    = ($urandom_range(1) == 0) ? COL_WR : COL_WRA;
    col.bank                  = $urandom();
    col.col                   = $urandom();
    col.qidx                  = $urandom();
    col.rob_idx               = $urandom();
    col.wdb_idx               = wr_live[entry].slot;
    col.half                  = half;
    col.last                  = (wr_live[entry].todo == 2'b00);
    if (col.last) begin
      free_exp_t f;
      f.cycle = cyc;
      f.slot  = wr_live[entry].slot;
      free_q.push_back(f);
      wr_live.delete(entry);
    end
    write_bursts++;
    wr_model++;
    issued = 1'b1;
  endtask

  task automatic drive_commands(bit idle);
    port_exp_t  exp;
    row_cmd_t   row;
    col_issue_t col;
    bit         issued;

    // row command, any op
    row      = '0;
    row.op   = row_op_e'($urandom_range(int'(ROW_SRX)));
    row.bank = $urandom();
    row.row  = $urandom();
    if (idle || $urandom_range(2) == 0) row.op = ROW_NOP;
    if (row.op == ROW_NOP && $urandom_range(1) == 0) begin
      row.bank = '0;
      row.row  = '0;
    end
    if (row.op == ROW_ACT) act_model++;

    // column command
    col    = '0;
    issued = 1'b0;
    // an open line is finished even when idle
    if (!idle || line_open) begin
      if (line_open || $urandom_range(99) < p_line) begin
        choose_read_burst(col, issued);
      end
      if (!issued && !line_open && $urandom_range(99) < p_write) begin
        choose_write_burst(col, issued);
      end else if (!issued && line_open && !idle && $urandom_range(99) < p_write / 2) begin
        choose_write_burst(col, issued);
      end
    end
    if (!issued) begin
      col = '0;
      if ($urandom_range(3) == 0) begin
        col.bank    = $urandom();
        col.col     = $urandom();
        col.wdb_idx = $urandom();
      end
    end

    row_cmd_i = row;
    col_issue_i = col;

    // expected port records
    exp.cycle = cyc;
    exp.row = '0;
    exp.col = '0;
    exp.wdata = '0;
    exp.wben = '0;
    if (row.op != ROW_NOP) begin
      exp.row     = row;
      exp.row.par = ref_row_par(exp.row);
    end
    if (col.op inside {COL_RD, COL_RDA, COL_WR, COL_WRA}) begin
      exp.col.op   = col.op;
      exp.col.bank = col.bank;
      exp.col.col  = col.col;
      exp.col.par  = ref_col_par(exp.col);
    end
    if (col.op inside {COL_WR, COL_WRA}) begin
      exp.wdata = wdb_data_mem[col.wdb_idx][col.half];
      exp.wben  = wdb_ben_mem[col.wdb_idx][col.half];
      for (int i = 0; i < BURST_BYTES; i++) begin
        if (!exp.wben[i]) exp.wdata[i*8+:8] = '0;
      end
    end
    port_q.push_back(exp);

    if (!fwd_credit_ok_o) fwd_credit_low++;
  endtask

  task automatic drive_parity(bit idle);
    phy_par_err_i = !idle && ($urandom_range(99) < p_par_err);
    par_clear_i   = !idle && ($urandom_range(49) == 0);
    if (phy_par_err_i) par_model++;
  endtask

  // one cycle of the testbench, at the falling edge
  task automatic step(bit idle);
    @(negedge clk_i);
    check_port();
    check_lines();
    check_free();
    check_parity_status();
    drive_device();
    drive_parity(idle);
    drive_commands(idle);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step(1'b0);
  endtask

  task automatic drain();
    while (line_open) step(1'b1);
    repeat (rl + 12) step(1'b1);
    if (line_open) fail("drain with a line open");
    if (line_q.size() != 0) fail("lines still expected after drain");
    if (dev_q.size() != 0 || dev_data_q.size() != 0) fail("device reads still pending");
    if (free_q.size() != 0) fail("slot frees still expected after drain");
  endtask

  // the statistics counters wrap
  task automatic check_stats(string where);
    if (stats_o.act_count != 32'(act_model)) begin
      fail($sformatf("%s: ACT count %0d, expected %0d", where, stats_o.act_count, 32'(act_model)));
    end
    if (stats_o.rd_count != 32'(rd_model)) begin
      fail($sformatf("%s: read count %0d, expected %0d", where, stats_o.rd_count, 32'(rd_model)));
    end
    if (stats_o.wr_count != 32'(wr_model)) begin
      fail($sformatf("%s: write count %0d, expected %0d", where, stats_o.wr_count, 32'(wr_model)));
    end
    if (stats_o.par_err_count != 16'(par_model)) begin
      fail($sformatf(
           "%s: parity count %0d, expected %0d", where, stats_o.par_err_count, 16'(par_model)));
    end
    if (stats_o.stray_rd_count != 16'(stray_model)) begin
      fail($sformatf(
           "%s: stray read count %0d, expected %0d", where, stats_o.stray_rd_count, 16'(stray_model)
           ));
    end
  endtask

  // idle defaults before the first step
  task automatic drive_idle();
    row_cmd_i     = '0;
    col_issue_i   = '0;
    phy_rvalid_i  = 1'b0;
    phy_rdata_i   = '0;
    phy_par_err_i = 1'b0;
    par_clear_i   = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    reset_models();
    repeat (3) @(negedge clk_i);
    if (phy_row_cmd_o != '0 || phy_col_cmd_o != '0) fail("records not NOP in reset");
    if (phy_wdata_o != '0 || phy_wben_o != '0) fail("write data not zero in reset");
    if (rob_line_valid_o || wdb_free_valid_o || par_err_event_o || phy_par_clear_o) begin
      fail("pulse in reset");
    end
    if (!rd_credit_ok_o || !fwd_credit_ok_o) fail("credits low in reset");
    if (stats_o != '0) fail("counters not cleared by reset");
    rst_ni = 1'b1;
  endtask

  // Reset the controller while the PHY keeps returning the bursts of reads
  // issued before the reset. They come back at their old spacing, and every
  // one must be dropped and counted without producing a line.
  task automatic reset_with_reads_in_flight();
    dev_ret_t stale[$];
    int       base;
    stale = dev_q;
    base  = cyc;
    apply_reset();
    foreach (stale[i]) begin
      dev_ret_t ret;
      ret.cycle = cyc + 2 + (stale[i].cycle - base);
      ret.data  = stale[i].data;
      dev_q.push_back(ret);
      stray_model++;
    end
    while (dev_q.size() != 0) step(1'b1);
    if (stray_model == 0) fail("no read data in flight at the reset");
    repeat (4) step(1'b1);
    check_stats("stray data");
    // stray data without any read in flight at all
    repeat (3) begin
      dev_ret_t ret;
      ret.cycle = cyc + 2;
      ret.data  = rand_burst();
      dev_q.push_back(ret);
      stray_model++;
      step(1'b1);
      step(1'b1);
    end
    repeat (4) step(1'b1);
    check_stats("stray data, idle");
  endtask

  // counters near the top, loaded through the hierarchy
  task automatic preload_counters();
    step(1'b1);
    force dut.act_count_q = 32'hFFFF_FFFD;
    force dut.rd_count_q = 32'hFFFF_FFFD;
    force dut.wr_count_q = 32'hFFFF_FFFD;
    step(1'b1);
    release dut.act_count_q;
    release dut.rd_count_q;
    release dut.wr_count_q;
    act_model = 64'hFFFF_FFFD;
    rd_model  = 64'hFFFF_FFFD;
    wr_model  = 64'hFFFF_FFFD;
  endtask

  initial begin
    int seed_rl;
    int window_bursts;
    int saturated_cycles;

    if (!$value$plusargs("rl=%d", seed_rl)) seed_rl = $urandom_range(RL_MAX, 1);
    rl              = seed_rl;
    par_lat_i       = 4'd4;
    p_line          = 40;
    p_write         = 40;
    p_fwd           = 30;
    p_par_err       = 2;
    check_rd_credit = 1'b0;
    rd_credit_low   = 0;
    fwd_credit_low  = 0;
    max_line_lat    = 0;
    drive_idle();
    apply_reset();

    // random mix
    $display("random mix at RL %0d", rl);
    run(20000);
    drain();
    check_stats("random mix");

    // reset with traffic in flight, the PHY is reset with the controller
    run(500);
    apply_reset();
    run(5000);
    drain();
    check_stats("after reset");

    // reset with reads in flight, the PHY keeps running
    p_line  = 100;
    p_write = 20;
    run(300);
    reset_with_reads_in_flight();
    p_line  = 40;
    p_write = 40;
    run(3000);
    drain();
    check_stats("after stray data");

    // read stream at the largest RL the tag fifo is sized for
    rl              = RL_MAX;
    p_line          = 100;
    p_write         = 0;
    p_fwd           = 0;
    check_rd_credit = 1'b1;
    window_bursts   = read_bursts;
    run(3000);
    if (read_bursts - window_bursts < 2990) fail("read stream did not reach one burst per cycle");
    check_rd_credit = 1'b0;
    drain();
    check_stats("read stream");

    // pipeline deeper than the sizing: credits must throttle without loss
    rl            = RL_DEEP;
    p_fwd         = 30;
    p_write       = 20;
    rd_credit_low = 0;
    run(500);
    window_bursts = read_bursts;
    run(3000);
    saturated_cycles = 3000;
    if (rd_credit_low == 0) fail("read credit never throttled at deep RL");
    if ((read_bursts - window_bursts) * (RL_DEEP + LINE_LAT) < saturated_cycles * (RL_MAX + 2)) begin
      fail($sformatf(
           "deep RL throughput %0d bursts in %0d cycles",
           read_bursts - window_bursts,
           saturated_cycles
           ));
    end
    drain();
    check_stats("deep pipeline");

    // forwards piled up behind long reads
    rl             = RL_MAX;
    p_line         = 100;
    p_fwd          = 90;
    p_write        = 60;
    fwd_credit_low = 0;
    run(4000);
    if (fwd_credit_low == 0) fail("forward credit never throttled");
    drain();
    check_stats("forward pile-up");

    // counters wrap
    p_line    = 50;
    p_write   = 50;
    p_fwd     = 20;
    p_par_err = 100;
    preload_counters();
    run(PAR_COUNT_MAX + 100);
    p_par_err = 2;
    drain();
    check_stats("wrap");

    $display("FIGURE read_bursts %0d fwd_bursts %0d write_bursts %0d lines %0d frees %0d",
             read_bursts, fwd_bursts, write_bursts, lines_seen, frees_seen);
    $display("FIGURE max_line_latency_beyond_rl %0d rd_credit_low %0d fwd_credit_low %0d",
             max_line_lat, rd_credit_low, fwd_credit_low);
    if (errors == 0 && lines_seen > 1000 && frees_seen > 100) begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
