`include "bhm_assert.svh"

module tb_power;
  import bhm_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int WATCHDOG = 400000;
  localparam int MAX_ERRORS = 50;
  localparam int WAIT_LIMIT = 20000;

  typedef enum int {
    M_INIT,
    M_ACTIVE,
    M_PDE,
    M_PD,
    M_PDX,
    M_SR_PREA,
    M_SRE,
    M_SR,
    M_SRX,
    M_DRAIN,
    M_QUIESCE,
    M_UPD_PHY,
    M_UPD_CTL,
    M_MRS_PREA,
    M_MRS
  } model_state_e;

  typedef enum int {
    FOR_PHY,
    FOR_CTL,
    FOR_MRS
  } drain_kind_e;

  typedef enum int {
    DEV_ACTIVE,
    DEV_PD,
    DEV_SR
  } dev_state_e;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1.25 clk_i = ~clk_i;

  cfg_power_t              cfg_i;
  logic                    init_done_i;
  logic       [NUM_PC-1:0] queue_empty_i;
  logic       [NUM_PC-1:0] ref_due_i;
  logic       [NUM_PC-1:0] ref_urgent_i;
  logic       [NUM_PC-1:0] banks_closed_i;
  logic       [NUM_PC-1:0] port_idle_i;
  logic       [NUM_PC-1:0] recovering_i;
  logic       [NUM_PC-1:0] dlq_empty_i;
  logic       [NUM_PC-1:0] dlq_soon_i;
  logic       [NUM_PC-1:0] sb_idle_i;
  logic                    wheel_wake_i;
  logic                    scrub_idle_i;
  logic                    scrub_hold_o;
  logic       [NUM_PC-1:0] scrub_queued;
  logic       [NUM_PC-1:0] entries_empty;
  logic                    ret_mrs_valid_i;
  logic       [       7:0] ret_mrs_value_i;
  logic                    ret_mrs_done_o;
  logic       [NUM_PC-1:0] sched_enable_o;
  logic       [NUM_PC-1:0] host_block_o;
  logic       [NUM_PC-1:0] self_refresh_o;
  logic       [NUM_PC-1:0] cmd_valid_o;
  row_cmd_t   [NUM_PC-1:0] cmd_o;
  logic       [NUM_PC-1:0] cmd_ready_i;
  logic                    sb_resync_o;
  logic                    phy_upd_req_i;
  logic                    phy_upd_ack_o;
  logic                    ctl_upd_req_o;
  logic                    ctl_upd_ack_i;
  pwr_state_e              state_o;
  logic                    upd_overrun_o;

  bhm_power dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .init_done_i    (init_done_i),
      .queue_empty_i  (entries_empty),
      .host_empty_i   (queue_empty_i),
      .ref_due_i      (ref_due_i),
      .ref_urgent_i   (ref_urgent_i),
      .banks_closed_i (banks_closed_i),
      .port_idle_i    (port_idle_i),
      .recovering_i   (recovering_i),
      .dlq_empty_i    (dlq_empty_i),
      .dlq_soon_i     (dlq_soon_i),
      .sb_idle_i      (sb_idle_i),
      .wheel_wake_i   (wheel_wake_i),
      .scrub_idle_i   (scrub_idle_i),
      .scrub_hold_o   (scrub_hold_o),
      .ret_mrs_valid_i(ret_mrs_valid_i),
      .ret_mrs_value_i(ret_mrs_value_i),
      .ret_mrs_done_o (ret_mrs_done_o),
      .sched_enable_o (sched_enable_o),
      .host_block_o   (host_block_o),
      .self_refresh_o (self_refresh_o),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_o          (cmd_o),
      .cmd_ready_i    (cmd_ready_i),
      .sb_resync_o    (sb_resync_o),
      .phy_upd_req_i  (phy_upd_req_i),
      .phy_upd_ack_o  (phy_upd_ack_o),
      .ctl_upd_req_o  (ctl_upd_req_o),
      .ctl_upd_ack_i  (ctl_upd_ack_i),
      .state_o        (state_o),
      .upd_overrun_o  (upd_overrun_o)
  );

  // queue_empty_i stands for the host lines, a queued scrub entry adds to them
  assign entries_empty = queue_empty_i & ~scrub_queued;

  int cyc = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk_i) cyc <= cyc + 1;

  always @(posedge clk_i) begin
    if (cyc > WATCHDOG) begin
      $display("FAILED: watchdog at cycle %0d", cyc);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $display("FAILED with %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  // reference model
  model_state_e              m_state;
  drain_kind_e               m_drain;
  row_op_e                   m_op;
  logic         [       7:0] m_value;
  bit           [NUM_PC-1:0] m_taken;
  bit                        m_pause;
  int                        m_pause_kept;
  bit                        m_to_sr;
  bit           [NUM_PC-1:0] m_sr;
  bit                        m_resync;
  bit                        m_mrs_done;
  bit                        m_overrun;
  bit                        m_stale;
  bit                        m_ctl_due;
  bit                        m_ack_seen;
  longint                    m_pd_count;
  longint                    m_sr_count;
  longint                    m_window;
  longint                    m_interval;
  bit           [NUM_PC-1:0] m_sb_prev1;
  bit                        m_hold;
  // settings as the design sees them, a cycle late
  cfg_power_t                m_cfg;
  bit           [NUM_PC-1:0] m_sb_prev2;

  function automatic void model_reset();
    m_state    = M_INIT;
    m_drain    = FOR_PHY;
    m_op       = ROW_NOP;
    m_value    = '0;
    m_taken    = '0;
    m_pause    = 1'b0;
    m_to_sr    = 1'b0;
    m_sr       = '0;
    m_resync   = 1'b0;
    m_mrs_done = 1'b0;
    m_overrun  = 1'b0;
    m_stale    = 1'b0;
    m_ctl_due  = 1'b0;
    m_ack_seen = 1'b0;
    m_pd_count = 0;
    m_sr_count = 0;
    m_window   = 0;
    m_interval = 0;
    m_sb_prev1 = '0;
    m_sb_prev2 = '0;
    m_cfg      = '0;
    m_hold     = 1'b0;
  endfunction

  function automatic bit m_offering();
    return m_state inside {M_PDE, M_PDX, M_SR_PREA, M_SRE, M_SRX, M_MRS_PREA, M_MRS};
  endfunction

  function automatic row_cmd_t m_cmd();
    row_cmd_t cmd;
    cmd    = '0;
    cmd.op = m_op;
    if (m_op == ROW_MRS) begin
      cmd.bank = MAX_BANK_W'(RET_MR);
      cmd.row  = MAX_ROW_W'(m_value);
    end
    return cmd;
  endfunction

  // compare every output with the model
  function automatic void check_outputs();
    bit         enable;
    bit         block;
    pwr_state_e state;
    enable = m_state inside {M_ACTIVE, M_DRAIN};
    block  = m_state inside {M_DRAIN, M_QUIESCE, M_UPD_PHY, M_UPD_CTL};
    case (m_state)
      M_PD, M_PDX: state = PWR_PD;
      M_SR, M_SRX: state = PWR_SR;
      default:     state = PWR_ACTIVE;
    endcase
    checks++;
    if (sched_enable_o !== {NUM_PC{enable}}) begin
      fail($sformatf("sched_enable %b, model %0d in %s", sched_enable_o, enable, m_state.name()));
    end
    if (host_block_o !== {NUM_PC{block}}) begin
      fail($sformatf("host_block %b, model %0d in %s", host_block_o, block, m_state.name()));
    end
    if (state_o !== state) fail($sformatf("state %0d, model %0d", state_o, state));
    if (phy_upd_ack_o !== (m_state == M_UPD_PHY)) fail($sformatf("phy_upd_ack %b", phy_upd_ack_o));
    if (ctl_upd_req_o !== (m_state == M_UPD_CTL)) fail($sformatf("ctl_upd_req %b", ctl_upd_req_o));
    if (self_refresh_o !== m_sr) fail($sformatf("self_refresh %b, model %b", self_refresh_o, m_sr));
    if (sb_resync_o !== m_resync) fail($sformatf("sb_resync %b", sb_resync_o));
    if (ret_mrs_done_o !== m_mrs_done) fail($sformatf("ret_mrs_done %b", ret_mrs_done_o));
    if (upd_overrun_o !== m_overrun) fail($sformatf("upd_overrun %b", upd_overrun_o));
    if (scrub_hold_o !== m_hold) begin
      fail($sformatf("scrub_hold %b, model %0d in %s", scrub_hold_o, m_hold, m_state.name()));
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      bit valid;
      valid = m_offering() && !m_pause && !m_taken[pc] && !cmd_ready_i[pc];
      if (cmd_valid_o[pc] !== valid) begin
        fail($sformatf(
             "pc%0d cmd_valid %b, model %0d in %s", pc, cmd_valid_o[pc], valid, m_state.name()));
      end else if (valid && cmd_o[pc] !== m_cmd()) begin
        fail($sformatf("pc%0d cmd %h, model %h", pc, cmd_o[pc], m_cmd()));
      end
    end
  endfunction

  // one clock edge of the model, with the inputs of this cycle
  function automatic void model_step();
    bit           [NUM_PC-1:0] take;
    bit                        all_taken;
    bit                        none_taken;
    bit                        host_idle;
    bit                        dlq_idle;
    bit                        recovering;
    bit                        phy_pending;
    bit                        mrs_pending;
    bit                        request;
    bit                        quiet;
    bit                        pd_quiet;
    bit                        pd_idle;
    bit                        pd_go;
    bit                        sr_pending;
    bit                        sr_go;
    bit                        pd_wake;
    bit                        sr_wake;
    bit                        window_full;
    bit                        tick;
    bit                        ctl_busy;
    bit                        urgent;
    longint                    window_max;
    model_state_e              next;
    bit                        pause;

    // a take is reported a cycle after the offer it took
    take = cmd_ready_i;
    all_taken = &(m_taken | take);
    none_taken = (m_taken == '0) && (take == '0);
    host_idle = &entries_empty;
    dlq_idle = &dlq_empty_i;
    recovering = recovering_i != '0;
    phy_pending = phy_upd_req_i && !m_stale;
    mrs_pending = ret_mrs_valid_i && !m_mrs_done;
    request = phy_pending || m_ctl_due || mrs_pending || wheel_wake_i;
    quiet = &sb_idle_i && &m_sb_prev1 && &m_sb_prev2;
    pd_quiet = host_idle && dlq_idle && ref_due_i == '0 && !recovering && !request;
    pd_idle = pd_quiet && &port_idle_i;
    pd_go = cfg_i.pd_enable && pd_idle && (m_pd_count + 1 >= longint'(m_cfg.pd_idle));
    sr_pending = cfg_i.sr_enable && &queue_empty_i && !request && dlq_idle && quiet &&
        !recovering && (m_sr_count + 1 >= longint'(m_cfg.sr_idle));
    sr_go = sr_pending && host_idle && m_hold && scrub_idle_i;
    pd_wake = !host_idle || ref_due_i != '0 || !dlq_idle || request || !cfg_i.pd_enable;
    sr_wake = !host_idle || !dlq_idle || request || !cfg_i.sr_enable;
    window_max = (m_cfg.upd_window == 0) ? 1 : longint'(m_cfg.upd_window);
    window_full = m_window + 1 >= window_max;
    urgent = ref_urgent_i != '0;
    tick = m_cfg.upd_interval != 0 && m_state != M_INIT &&
        (m_interval + 1 >= longint'(m_cfg.upd_interval));
    ctl_busy = m_drain == FOR_CTL && m_state inside {M_DRAIN, M_QUIESCE, M_UPD_CTL};

    // single-cycle outputs
    m_resync = 1'b0;
    m_overrun = 1'b0;
    m_mrs_done = 1'b0;

    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (take[pc] && m_op == ROW_SRE) m_sr[pc] = 1'b1;
      if (take[pc] && m_op == ROW_SRX) m_sr[pc] = 1'b0;
    end

    // counters see the state before the edge
    // a busy command port alone holds the power-down count
    if (m_state != M_ACTIVE || !pd_quiet) m_pd_count = 0;
    else if (pd_idle) m_pd_count++;
    m_sr_count = (m_state != M_INIT && &queue_empty_i) ? m_sr_count + 1 : 0;
    m_interval = (m_cfg.upd_interval != 0 && m_state != M_INIT && !tick) ? m_interval + 1 : 0;
    if (!phy_upd_req_i) m_stale = 1'b0;

    next = m_state;
    m_taken |= take;
    pause   = m_pause;
    m_pause = 1'b0;
    case (m_state)
      M_INIT:  if (init_done_i) next = M_ACTIVE;
      M_ACTIVE: begin
        m_taken = '0;
        if (!recovering) begin
          if (mrs_pending) begin
            m_drain = FOR_MRS;
            next    = M_DRAIN;
          end else if (phy_pending) begin
            m_drain = FOR_PHY;
            next    = M_DRAIN;
          end else if (m_ctl_due) begin
            m_drain = FOR_CTL;
            next    = M_DRAIN;
          end else if (sr_pending) begin
            if (sr_go) begin
              m_op = ROW_PREA;
              next = M_SR_PREA;
            end
          end else if (pd_go) begin
            m_op = ROW_PDE;
            next = M_PDE;
          end
        end
      end
      // an entry is withdrawn after a cycle without an offer, unless a take then arrives
      M_PDE: begin
        if (all_taken) begin
          next = M_PD;
          if (pause) m_pause_kept++;
        end else if (pd_wake && none_taken) begin
          m_pause = !pause;
          if (pause) next = M_ACTIVE;
        end else if (pause) begin
          m_pause_kept++;
        end
      end
      M_PD: begin
        m_taken = '0;
        if (sr_go || (pd_wake && !recovering)) begin
          m_to_sr = sr_go;
          m_op    = ROW_PDX;
          next    = M_PDX;
        end
      end
      M_PDX: begin
        if (all_taken) begin
          m_taken = '0;
          if (m_to_sr && sr_go) begin
            m_op = ROW_PREA;
            next = M_SR_PREA;
          end else begin
            next = M_ACTIVE;
          end
        end
      end
      M_SR_PREA, M_SRE: begin
        if (all_taken) begin
          m_taken = '0;
          if (m_state == M_SR_PREA) begin
            m_op = ROW_SRE;
            next = M_SRE;
          end else begin
            next = M_SR;
          end
        end else if ((sr_wake || !dlq_idle || !quiet) && none_taken) begin
          m_pause = !pause;
          if (pause) next = M_ACTIVE;
        end else if (pause) begin
          m_pause_kept++;
        end
      end
      M_SR: begin
        m_taken = '0;
        if (sr_wake && !recovering) begin
          m_op = ROW_SRX;
          next = M_SRX;
        end
      end
      M_SRX: begin
        if (all_taken) begin
          m_resync = 1'b1;
          next     = M_ACTIVE;
        end
      end
      M_DRAIN: begin
        if (m_drain == FOR_PHY && !phy_upd_req_i) begin
          next = M_ACTIVE;
        end else if (m_drain == FOR_MRS) begin
          if (&port_idle_i && !recovering) begin
            m_op = ROW_PREA;
            next = M_MRS_PREA;
          end
        end else if (ref_due_i == '0 && !urgent && dlq_soon_i == '0 && !recovering) begin
          next = M_QUIESCE;
        end
      end
      M_QUIESCE: begin
        if (m_drain == FOR_PHY && !phy_upd_req_i) next = M_ACTIVE;
        else if (urgent) next = M_DRAIN;
        else if (&port_idle_i && !recovering) next = (m_drain == FOR_PHY) ? M_UPD_PHY : M_UPD_CTL;
      end
      M_UPD_PHY: begin
        if (!phy_upd_req_i) begin
          next = M_ACTIVE;
        end else if (window_full || urgent) begin
          m_overrun = 1'b1;
          m_stale   = 1'b1;
          next      = M_ACTIVE;
        end
      end
      M_UPD_CTL: begin
        if (m_ack_seen && !ctl_upd_ack_i) begin
          m_ctl_due = 1'b0;
          next      = M_ACTIVE;
        end else if (window_full || urgent) begin
          m_overrun = 1'b1;
          m_ctl_due = 1'b0;
          next      = M_ACTIVE;
        end
        m_ack_seen = m_ack_seen || ctl_upd_ack_i;
      end
      M_MRS_PREA: begin
        if (all_taken) begin
          m_taken = '0;
          m_op    = ROW_MRS;
          m_value = ret_mrs_value_i;
          next    = M_MRS;
        end
      end
      M_MRS: begin
        if (all_taken) begin
          m_mrs_done = 1'b1;
          next       = M_ACTIVE;
        end
      end
      default: next = M_INIT;
    endcase

    if (tick && !ctl_busy) m_ctl_due = 1'b1;
    m_hold = (sr_pending && m_state inside {M_ACTIVE, M_PD}) ||
        next inside {M_SR_PREA, M_SRE, M_SR, M_SRX} || (next == M_PDX && m_to_sr);
    if (next != M_UPD_CTL) m_ack_seen = 1'b0;
    m_window   = (next == m_state && m_state inside {M_UPD_PHY, M_UPD_CTL}) ? m_window + 1 : 0;
    m_state    = next;
    m_sb_prev2 = m_sb_prev1;
    m_sb_prev1 = sb_idle_i;
    m_cfg      = cfg_i;
  endfunction

  // the model takes the same edge as the design, with the inputs the design samples
  always @(posedge clk_i) if (rst_ni) model_step();

  // device stand-in per pseudo channel: order of the maintenance commands
  dev_state_e [NUM_PC-1:0] dev;
  bit         [NUM_PC-1:0] prea_seen;
  int                      pde_count     [NUM_PC];
  int                      pdx_count     [NUM_PC];
  int                      sre_count     [NUM_PC];
  int                      srx_count     [NUM_PC];
  int                      mrs_count     [NUM_PC];
  int                      prea_count    [NUM_PC];
  logic       [       7:0] mrs_last_value[NUM_PC];

  function automatic void dev_reset_counts();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pde_count[pc]  = 0;
      pdx_count[pc]  = 0;
      sre_count[pc]  = 0;
      srx_count[pc]  = 0;
      mrs_count[pc]  = 0;
      prea_count[pc] = 0;
    end
  endfunction

  function automatic void dev_command(int pc, row_cmd_t cmd);
    if (sched_enable_o[pc]) fail($sformatf("pc%0d took %s while scheduling", pc, cmd.op.name()));
    case (cmd.op)
      ROW_PDE: begin
        if (dev[pc] != DEV_ACTIVE) fail($sformatf("pc%0d PDE outside active", pc));
        dev[pc] = DEV_PD;
        pde_count[pc]++;
      end
      ROW_PDX: begin
        if (dev[pc] != DEV_PD) fail($sformatf("pc%0d PDX outside power-down", pc));
        dev[pc] = DEV_ACTIVE;
        pdx_count[pc]++;
      end
      ROW_PREA: begin
        if (dev[pc] != DEV_ACTIVE) fail($sformatf("pc%0d PREA outside active", pc));
        prea_seen[pc] = 1'b1;
        prea_count[pc]++;
      end
      ROW_SRE: begin
        if (dev[pc] != DEV_ACTIVE) fail($sformatf("pc%0d SRE outside active", pc));
        if (!prea_seen[pc]) fail($sformatf("pc%0d SRE without PREA first", pc));
        dev[pc] = DEV_SR;
        sre_count[pc]++;
      end
      ROW_SRX: begin
        if (dev[pc] != DEV_SR) fail($sformatf("pc%0d SRX outside self-refresh", pc));
        dev[pc] = DEV_ACTIVE;
        srx_count[pc]++;
      end
      ROW_MRS: begin
        if (dev[pc] != DEV_ACTIVE) fail($sformatf("pc%0d MRS outside active", pc));
        if (!prea_seen[pc]) fail($sformatf("pc%0d MRS without PREA first", pc));
        if (cmd.bank != MAX_BANK_W'(RET_MR)) fail($sformatf("pc%0d MRS to MR%0d", pc, cmd.bank));
        mrs_last_value[pc] = cmd.row[7:0];
        mrs_count[pc]++;
      end
      default: fail($sformatf("pc%0d unexpected %s", pc, cmd.op.name()));
    endcase
    if (cmd.op != ROW_PREA && cmd.op != ROW_PDX) prea_seen[pc] = 1'b0;
  endfunction

  // environment
  int              p_ready        [NUM_PC];
  bit              auto_mrs_drop;
  int              ctl_ack_delay;
  int              ctl_ack_hold;
  bit              ctl_ack_never;
  int              ctl_req_seen;
  int              ctl_ack_timer;
  int              mrs_done_seen;
  int              overruns_seen;
  int              resyncs_seen;
  int              ack_rises;
  int              ctl_rises;
  bit              mrs_drop_next;
  bit              ack_prev;
  bit              ctl_prev;
  int              ack_high_run;
  int              ack_rise_cycle;
  int              ctl_rise_cycle [     $];

  // one cycle: check, drive this cycle's inputs, step the model
  bit [NUM_PC-1:0] take_pending;

  task automatic cycle();
    bit [NUM_PC-1:0] take;
    @(negedge clk_i);
    cmd_ready_i  = take_pending;
    take_pending = '0;
    #0.01;
    if (rst_ni) check_outputs();

    // retention unit drops its request the cycle after done
    if (mrs_drop_next) begin
      ret_mrs_valid_i = 1'b0;
      mrs_drop_next   = 1'b0;
    end
    if (ret_mrs_done_o) begin
      mrs_done_seen++;
      if (auto_mrs_drop) mrs_drop_next = 1'b1;
    end
    if (upd_overrun_o) overruns_seen++;
    if (sb_resync_o) resyncs_seen++;
    scrub_step();

    // controller update handshake on the PHY side
    if (ctl_upd_req_o && !ctl_prev) begin
      ctl_rises++;
      ctl_rise_cycle.push_back(cyc);
      ctl_ack_timer = ctl_ack_delay;
    end
    if (ctl_upd_req_o && !ctl_ack_never) begin
      if (!ctl_upd_ack_i) begin
        if (ctl_ack_timer == 0) begin
          ctl_upd_ack_i = 1'b1;
          ctl_ack_timer = ctl_ack_hold;
        end else begin
          ctl_ack_timer--;
        end
      end else if (ctl_ack_timer == 0) begin
        ctl_upd_ack_i = 1'b0;
        ctl_ack_timer = 1 << 20;
      end else begin
        ctl_ack_timer--;
      end
    end
    if (!ctl_upd_req_o) ctl_upd_ack_i = 1'b0;
    ctl_prev = ctl_upd_req_o;

    if (phy_upd_ack_o && !ack_prev) begin
      ack_rises++;
      ack_rise_cycle = cyc;
      ack_high_run   = 0;
    end
    if (phy_upd_ack_o) ack_high_run++;
    ack_prev = phy_upd_ack_o;

    // Scheduler stand-in: takes an offered command at random, never while enabled, and
    // reports the take from its command register in the next cycle.
    for (int pc = 0; pc < NUM_PC; pc++) begin
      take[pc] = cmd_valid_o[pc] && !sched_enable_o[pc] && recovering_i[pc] == 1'b0 &&
          ($urandom_range(99) < p_ready[pc]);
    end
    take_pending = take;


    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (take[pc]) dev_command(pc, cmd_o[pc]);
      if (take[pc] && cmd_o[pc].op == ROW_PREA) banks_closed_i[pc] = 1'b1;
      // scheduling may open banks
      if (sched_enable_o[pc] && $urandom_range(15) == 0) banks_closed_i[pc] = 1'b0;
    end
  endtask

  // Scrub walker stand-in. An offer appears only after a cycle without the hold, as the
  // walker loads it, waits a few cycles to be queued, and the entry then stays in the
  // queue for a while.
  bit scrub_on;
  int scrub_gap;
  int scrub_timer;
  int scrub_offer_wait;
  int scrub_busy         [NUM_PC];
  int scrub_pc;
  int scrub_offers;
  int scrub_queued_count;
  bit hold_prev;

  function automatic void scrub_reset();
    scrub_idle_i = 1'b1;
    scrub_queued = '0;
    scrub_timer  = 0;
    hold_prev    = 1'b0;
    for (int pc = 0; pc < NUM_PC; pc++) scrub_busy[pc] = 0;
  endfunction

  function automatic void scrub_step();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (scrub_busy[pc] > 0) scrub_busy[pc]--;
      scrub_queued[pc] = scrub_busy[pc] > 0;
    end
    if (!scrub_idle_i) begin
      if (scrub_offer_wait == 0) begin
        scrub_idle_i = 1'b1;
        scrub_busy[scrub_pc] = $urandom_range(30, 4);
        scrub_queued[scrub_pc] = 1'b1;
        scrub_queued_count++;
      end else begin
        scrub_offer_wait--;
      end
    end else if (scrub_timer > 0) begin
      if (!hold_prev) scrub_timer--;
    end else if (scrub_on && !hold_prev && scrub_busy[scrub_pc^1] == 0) begin
      scrub_pc         = scrub_pc ^ 1;
      scrub_idle_i     = 1'b0;
      scrub_offer_wait = $urandom_range(3);
      scrub_timer      = scrub_gap;
      scrub_offers++;
    end
    hold_prev = scrub_hold_o;
  endfunction

  task automatic run(int n);
    repeat (n) cycle();
  endtask

  // wait for a model state, bounded
  task automatic wait_state(model_state_e want, string what);
    int limit;
    limit = WAIT_LIMIT;
    while (m_state != want && limit > 0) begin
      cycle();
      limit--;
    end
    if (m_state != want) fail($sformatf("%s: %s never reached", what, want.name()));
  endtask

  function automatic void env_idle();
    queue_empty_i   = '1;
    ref_due_i       = '0;
    ref_urgent_i    = '0;
    port_idle_i     = '1;
    recovering_i    = '0;
    dlq_empty_i     = '1;
    dlq_soon_i      = '0;
    sb_idle_i       = '1;
    wheel_wake_i    = 1'b0;
    phy_upd_req_i   = 1'b0;
    ret_mrs_valid_i = 1'b0;
  endfunction

  function automatic void env_busy();
    env_idle();
    queue_empty_i = '0;
    port_idle_i   = '0;
  endfunction

  task automatic do_reset(int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    init_done_i = 1'b0;
    repeat (cycles) begin
      @(negedge clk_i);
      if (sched_enable_o !== '0 || host_block_o !== '0 || cmd_valid_o !== '0 ||
          self_refresh_o !== '0 || phy_upd_ack_o !== 1'b0 || ctl_upd_req_o !== 1'b0 ||
          sb_resync_o !== 1'b0 || ret_mrs_done_o !== 1'b0 || upd_overrun_o !== 1'b0 ||
          state_o !== PWR_ACTIVE) begin
        fail("outputs active in reset");
      end
    end
    model_reset();
    scrub_reset();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      dev[pc]       = DEV_ACTIVE;
      prea_seen[pc] = 1'b0;
    end
    ctl_upd_ack_i = 1'b0;
    cmd_ready_i   = '0;
    take_pending  = '0;
    mrs_drop_next = 1'b0;
    rst_ni        = 1'b1;
  endtask

  task automatic start(cfg_power_t cfg);
    cfg_i = cfg;
    env_busy();
    do_reset(3);
    run(5);
    if (sched_enable_o != '0) fail("scheduling before init done");
    init_done_i = 1'b1;
    run(3);
  endtask

  function automatic cfg_power_t base_cfg();
    cfg_power_t cfg;
    cfg              = POWER_DEFAULT;
    cfg.pd_enable    = 1'b1;
    cfg.sr_enable    = 1'b0;
    cfg.pd_idle      = 16'd20;
    cfg.sr_idle      = 32'd300;
    cfg.upd_window   = 16'd40;
    cfg.upd_interval = 32'd0;
    return cfg;
  endfunction

  // power-down entry after exactly PWR_PD_IDLE idle cycles, and exit on one trigger
  task automatic test_power_down(int trigger);
    int idle_start;
    int fall;
    int limit;
    start(base_cfg());
    run(10);

    // a break shorter than the idle time restarts the count
    env_idle();
    run(int'(cfg_i.pd_idle) - 2);
    queue_empty_i[$urandom_range(NUM_PC-1)] = 1'b0;
    run(1);
    env_idle();
    idle_start = cyc;
    fall       = -1;
    limit      = 200;
    while (fall < 0 && limit > 0) begin
      cycle();
      if (sched_enable_o == '0) fall = cyc;
      limit--;
    end
    if (fall < 0) fail("no power-down entry");
    else if (fall - idle_start != int'(cfg_i.pd_idle)) begin
      fail($sformatf(
           "scheduling stopped %0d cycles after idle, PWR_PD_IDLE is %0d",
           fall - idle_start,
           cfg_i.pd_idle
           ));
    end
    wait_state(M_PD, "power-down");
    if (state_o != PWR_PD) fail("PWR_STATE not power-down");
    for (int pc = 0; pc < NUM_PC; pc++) if (dev[pc] != DEV_PD) fail("device not in power-down");
    run($urandom_range(30, 5));

    // exit trigger
    case (trigger)
      0: queue_empty_i[$urandom_range(NUM_PC-1)] = 1'b0;
      1: ref_due_i[$urandom_range(NUM_PC-1)] = 1'b1;
      2: dlq_empty_i[$urandom_range(NUM_PC-1)] = 1'b0;
      3: phy_upd_req_i = 1'b1;
      4: wheel_wake_i = 1'b1;
      5: begin
        ret_mrs_valid_i = 1'b1;
        ret_mrs_value_i = 8'($urandom());
      end
      default: cfg_i.pd_enable = 1'b0;
    endcase
    wait_state(M_PDX, "power-down exit");
    wait_state(M_ACTIVE, "active after PDX");
    for (int pc = 0; pc < NUM_PC; pc++) if (dev[pc] != DEV_ACTIVE) fail("device not active");
    run(2);
    if (trigger == 5) begin
      wait_state(M_MRS, "MRS after power-down");
      wait_state(M_ACTIVE, "active after MRS");
    end
    if (trigger == 3) begin
      wait_state(M_UPD_PHY, "update after power-down");
      phy_upd_req_i = 1'b0;
      wait_state(M_ACTIVE, "active after update");
    end
    env_busy();
    run(20);
  endtask

  // Refreshes pulled in every bank interval keep each command port busy for a few cycles,
  // staggered between the pseudo channels. The channel must still reach power-down, leave it
  // when a refresh is due, and enter it again once nothing is due.
  task automatic test_pd_between_refreshes(int interval, int flight);
    cfg_power_t cfg;
    int         bound;
    int         waited;
    cfg         = base_cfg();
    cfg.pd_idle = 16'd64;
    start(cfg);
    env_idle();
    bound = (64 / (interval - 2 * flight) + 3) * interval;
    for (int round = 0; round < 3; round++) begin
      waited = 0;
      while (m_state != M_PD && waited < bound) begin
        port_idle_i[0] = (waited % interval) >= flight;
        port_idle_i[1] = ((waited + interval / 2) % interval) >= flight;
        cycle();
        waited++;
      end
      if (m_state != M_PD) begin
        fail($sformatf(
             "round %0d: no power-down in %0d cycles with the port busy %0d of every %0d",
             round,
             bound,
             flight,
             interval
             ));
        break;
      end
      port_idle_i = '1;
      run($urandom_range(interval, 4 * interval));
      ref_due_i[round%NUM_PC] = 1'b1;
      cycle();
      if (m_state != M_PDX)
        fail($sformatf("round %0d: no PDX a cycle after the refresh was due", round));
      wait_state(M_ACTIVE, "active after PDX for a refresh");
      for (int i = 0; i < 3 * interval; i++) begin
        port_idle_i[0] = (i % interval) >= flight;
        port_idle_i[1] = ((i + interval / 2) % interval) >= flight;
        cycle();
        if (m_state != M_ACTIVE) fail("power-down entered while a refresh was due");
      end
      ref_due_i = '0;
    end
    env_busy();
    run(20);
  endtask

  // self-refresh from active or from power-down, exit on one trigger
  task automatic test_self_refresh(int trigger, bit via_pd);
    cfg_power_t cfg;
    cfg           = base_cfg();
    cfg.pd_enable = via_pd;
    cfg.sr_enable = 1'b1;
    cfg.sr_idle   = via_pd ? 32'd120 : 32'd60;
    start(cfg);
    env_idle();

    // refreshes and port activity do not restart the self-refresh count
    for (int i = 0; i < 8; i++) begin
      run(5);
      ref_due_i[$urandom_range(NUM_PC-1)] = 1'b1;
      port_idle_i = '0;
      run(3);
      env_idle();
    end
    wait_state(M_SR, "self-refresh");
    if (state_o != PWR_SR) fail("PWR_STATE not self-refresh");
    if (self_refresh_o != '1) fail("self_refresh_o low in self-refresh");
    for (int pc = 0; pc < NUM_PC; pc++) if (dev[pc] != DEV_SR) fail("device not in self-refresh");
    run($urandom_range(40, 5));

    // a refresh falling due does not end self-refresh
    ref_due_i = '1;
    run(10);
    if (m_state != M_SR) fail("self-refresh left for a due refresh");
    ref_due_i = '0;

    case (trigger)
      0: queue_empty_i[$urandom_range(NUM_PC-1)] = 1'b0;
      1: dlq_empty_i[$urandom_range(NUM_PC-1)] = 1'b0;
      2: phy_upd_req_i = 1'b1;
      3: wheel_wake_i = 1'b1;
      4: begin
        ret_mrs_valid_i = 1'b1;
        ret_mrs_value_i = 8'($urandom());
      end
      default: cfg_i.sr_enable = 1'b0;
    endcase
    wait_state(M_SRX, "self-refresh exit");
    wait_state(M_ACTIVE, "active after SRX");
    if (self_refresh_o != '0) fail("self_refresh_o high after SRX");
    if (trigger == 2) begin
      wait_state(M_UPD_PHY, "update after self-refresh");
      phy_upd_req_i = 1'b0;
    end
    if (trigger == 4) wait_state(M_MRS, "MRS after self-refresh");
    wait_state(M_ACTIVE, "active at the end");
    env_busy();
    run(20);
  endtask

  // pending supplemental refreshes and a busy receiver hold off self-refresh entry
  task automatic test_sr_held_by_deadlines();
    cfg_power_t cfg;
    cfg           = base_cfg();
    cfg.pd_enable = 1'b0;
    cfg.sr_enable = 1'b1;
    cfg.sr_idle   = 32'd50;
    start(cfg);
    env_idle();
    dlq_empty_i[0] = 1'b0;
    run(200);
    if (m_state != M_ACTIVE || sched_enable_o != '1)
      fail("self-refresh entered with deadline entries");
    dlq_empty_i  = '1;
    sb_idle_i[1] = 1'b0;
    run(100);
    if (m_state != M_ACTIVE) fail("self-refresh entered with a frame in progress");
    // a frame ending during the entry abandons it while no command has been taken
    p_ready[0] = 0;
    p_ready[1] = 0;
    sb_idle_i  = '1;
    wait_state(M_SR_PREA, "self-refresh entry");
    run(2);
    if (m_taken != '0) fail("PREA taken before the frame, so the entry cannot be abandoned");
    sb_idle_i[0] = 1'b0;
    run(2);
    if (m_state != M_ACTIVE) fail("entry not abandoned");
    sb_idle_i  = '1;
    p_ready[0] = 60;
    p_ready[1] = 60;
    wait_state(M_SR, "self-refresh after the frame");
    env_busy();
    wait_state(M_ACTIVE, "active");
    run(20);
  endtask

  // patrol scrub at a short interval: self-refresh is still reached, nothing is offered
  // while it lasts, and scrubbing resumes after the exit
  task automatic test_sr_with_scrub(bit via_pd);
    cfg_power_t cfg;
    int         offers;
    int         entries;
    int         due_cycle;
    cfg           = base_cfg();
    cfg.pd_enable = via_pd;
    cfg.pd_idle   = 16'd8;
    cfg.sr_enable = 1'b1;
    cfg.sr_idle   = 32'd400;
    start(cfg);
    scrub_on  = 1'b1;
    scrub_gap = 10;
    env_idle();
    due_cycle = cyc + int'(cfg.sr_idle);
    wait_state(M_SR, "self-refresh with scrub");
    if (cyc < due_cycle) fail("self-refresh before PWR_SR_IDLE host-idle cycles");
    if (scrub_queued_count < 8) begin
      fail($sformatf("%0d scrub entries before self-refresh", scrub_queued_count));
    end
    offers  = scrub_offers;
    entries = scrub_queued_count;
    run(300);
    if (m_state != M_SR) fail("self-refresh left without a host request");
    if (scrub_offers != offers || scrub_queued_count != entries || scrub_queued != '0) begin
      fail("scrub entry offered or queued in self-refresh");
    end

    // a host line ends it, and the walker runs again
    queue_empty_i[$urandom_range(NUM_PC-1)] = 1'b0;
    wait_state(M_ACTIVE, "active after SRX");
    run(5);
    env_busy();
    run(200);
    if (scrub_offers - offers < 4) fail("scrub does not resume after self-refresh");

    // host lines restart the count, scrub entries do not
    env_idle();
    run(int'(cfg.sr_idle) - 50);
    queue_empty_i[0] = 1'b0;
    run(1);
    env_idle();
    due_cycle = cyc + int'(cfg.sr_idle);
    wait_state(M_SR, "self-refresh after a host line");
    if (cyc < due_cycle) fail("host line did not restart the count");
    scrub_on = 1'b0;
    env_busy();
    wait_state(M_ACTIVE, "active");
    run(20);
  endtask

  // PHY update with refreshes owed and a deadline entry turning urgent
  task automatic test_update_drain();
    int req_cycle;
    int ref_clear;
    int soon_clear;
    int idle_cycle;
    cfg_power_t cfg;
    cfg           = base_cfg();
    cfg.pd_enable = 1'b0;
    start(cfg);
    env_busy();
    ref_due_i  = 2'b10;
    dlq_soon_i = 2'b01;
    run(3);
    phy_upd_req_i = 1'b1;
    req_cycle     = cyc;
    run(2);
    if (host_block_o != '1 || sched_enable_o != '1) fail("drain does not block hosts");
    run(25);
    if (phy_upd_ack_o) fail("acknowledged with a refresh owed");
    ref_due_i = '0;
    ref_clear = cyc;
    run(15);
    if (phy_upd_ack_o || sched_enable_o != '1) fail("stopped with a soon deadline entry");
    dlq_soon_i = '0;
    soon_clear = cyc;
    run(3);
    if (sched_enable_o != '0) fail("scheduling not stopped after the drain");
    run(10);
    if (phy_upd_ack_o) fail("acknowledged with ports busy");
    port_idle_i = '1;
    idle_cycle  = cyc;
    wait_state(M_UPD_PHY, "PHY update window");
    if (ack_rise_cycle - idle_cycle > 3) fail("ack late after the ports went idle");
    run(int'(cfg_i.upd_window) / 2);
    phy_upd_req_i = 1'b0;
    wait_state(M_ACTIVE, "active after the update");
    if (overruns_seen != 0) fail("overrun counted for a window within its maximum");
    $display("update: request %0d, refresh clear %0d, soon clear %0d, ports idle %0d, ack %0d",
             req_cycle, ref_clear, soon_clear, idle_cycle, ack_rise_cycle);
    run(20);
  endtask

  // a PHY update held past its maximum
  task automatic test_update_overrun(int window);
    cfg_power_t cfg;
    int start_count;
    cfg            = base_cfg();
    cfg.pd_enable  = 1'b0;
    cfg.upd_window = 16'(window);
    start(cfg);
    env_idle();
    start_count   = overruns_seen;
    phy_upd_req_i = 1'b1;
    wait_state(M_UPD_PHY, "PHY update window");
    while (phy_upd_ack_o) cycle();
    run(1);
    if (ack_high_run != ((window == 0) ? 1 : window)) begin
      fail($sformatf("ack held %0d cycles, UPD_WINDOW.MAX is %0d", ack_high_run, window));
    end
    if (overruns_seen != start_count + 1) fail("overrun not counted once");
    if (sched_enable_o != '1) fail("scheduling not resumed after overrun");

    // the stale request gets no second window
    run(100);
    if (phy_upd_ack_o || overruns_seen != start_count + 1) fail("second window for one request");
    phy_upd_req_i = 1'b0;
    run(5);
    phy_upd_req_i = 1'b1;
    wait_state(M_UPD_PHY, "second request");
    phy_upd_req_i = 1'b0;
    wait_state(M_ACTIVE, "active");
    run(10);
  endtask

  // urgent refresh: no window opens while it lasts, and an open window closes as an overrun
  task automatic test_update_urgent();
    cfg_power_t cfg;
    int start_count;
    int held;
    cfg              = base_cfg();
    cfg.pd_enable    = 1'b0;
    cfg.upd_window   = 16'd2000;
    cfg.upd_interval = 32'd0;
    start(cfg);
    env_idle();
    start_count = overruns_seen;

    // urgent during the drain and the quiesce sends the channel back to scheduling
    ref_urgent_i[0] = 1'b1;
    phy_upd_req_i = 1'b1;
    run(30);
    if (m_state != M_DRAIN || sched_enable_o != '1 || phy_upd_ack_o) begin
      fail("update drain ended with refresh urgent");
    end
    ref_urgent_i[0] = 1'b0;
    port_idle_i     = '0;
    wait_state(M_QUIESCE, "quiesce");
    run(3);
    ref_urgent_i[1] = 1'b1;
    run(1);
    if (m_state != M_DRAIN || sched_enable_o != '1) fail("quiesce kept with refresh urgent");
    ref_urgent_i = '0;
    port_idle_i  = '1;
    wait_state(M_UPD_PHY, "PHY update window");

    // the window closes in the cycle after refresh turns urgent
    held = $urandom_range(300, 20);
    run(held);
    if (!phy_upd_ack_o) fail("window closed before refresh turned urgent");
    ref_urgent_i[$urandom_range(NUM_PC-1)] = 1'b1;
    run(1);
    ref_urgent_i = '0;
    run(1);
    if (phy_upd_ack_o) fail("window still open after refresh turned urgent");
    if (ack_high_run != held + 1) begin
      fail($sformatf("ack held %0d cycles, urgent after %0d", ack_high_run, held + 1));
    end
    if (overruns_seen != start_count + 1) fail("window closed for refresh not counted as overrun");
    run(50);
    if (phy_upd_ack_o) fail("second window for one request");
    phy_upd_req_i = 1'b0;
    wait_state(M_ACTIVE, "active");

    // a controller update likewise
    ctl_ack_never = 1'b1;
    cfg_i.upd_interval = 32'd100;
    wait_state(M_UPD_CTL, "controller update window");
    cfg_i.upd_interval = 32'd0;
    run(10);
    ref_urgent_i[$urandom_range(NUM_PC-1)] = 1'b1;
    run(2);
    ref_urgent_i = '0;
    if (ctl_upd_req_o) fail("controller window still open after refresh turned urgent");
    if (overruns_seen != start_count + 2) fail("controller window closed for refresh not counted");
    ctl_ack_never = 1'b0;
    wait_state(M_ACTIVE, "active");
    run(20);
  endtask

  // controller updates at UPD_INTERVAL
  task automatic test_ctl_updates(int interval, bit never_ack);
    cfg_power_t cfg;
    int first;
    int rises;
    cfg              = base_cfg();
    cfg.pd_enable    = 1'b0;
    cfg.upd_interval = 32'(interval);
    cfg.upd_window   = 16'd30;
    ctl_ack_never    = never_ack;
    ctl_ack_delay    = 3;
    ctl_ack_hold     = 4;
    start(cfg);
    env_idle();
    first = ctl_rises;
    ctl_rise_cycle.delete();
    run(interval * 6 + 20);
    rises = ctl_rises - first;
    if (rises < 5 || rises > 7) fail($sformatf("%0d controller updates in 6 intervals", rises));
    for (int i = 1; i < ctl_rise_cycle.size(); i++) begin
      if (ctl_rise_cycle[i] - ctl_rise_cycle[i-1] != interval) begin
        fail($sformatf(
             "controller updates %0d cycles apart, interval %0d",
             ctl_rise_cycle[i] - ctl_rise_cycle[i-1],
             interval
             ));
      end
    end
    ctl_ack_never = 1'b0;
    cfg_i.upd_interval = '0;
    run(60);
  endtask

  // retention mode-register write from active
  task automatic test_mrs();
    logic [7:0] value;
    int         start_count;
    start(base_cfg());
    env_busy();
    run(10);
    value       = 8'($urandom());
    start_count = mrs_done_seen;
    for (int pc = 0; pc < NUM_PC; pc++) mrs_count[pc] = 0;
    ret_mrs_valid_i = 1'b1;
    ret_mrs_value_i = value;
    run(4);
    if (host_block_o != '1) fail("MRS drain does not block hosts");
    port_idle_i = '1;
    wait_state(M_MRS, "MRS");
    wait_state(M_ACTIVE, "active after MRS");
    run(5);
    if (mrs_done_seen != start_count + 1) fail("ret_mrs_done not pulsed once");
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (mrs_count[pc] != 1 || mrs_last_value[pc] != value) begin
        fail($sformatf(
             "pc%0d MRS count %0d value %h, expected one of %h",
             pc,
             mrs_count[pc],
             mrs_last_value[pc],
             value
             ));
      end
    end
    run(20);
  endtask

  // reset in every state of the sequence
  task automatic test_reset_in(model_state_e target);
    cfg_power_t cfg;
    cfg              = base_cfg();
    cfg.sr_enable    = target inside {M_SR_PREA, M_SRE, M_SR, M_SRX};
    cfg.pd_enable    = !cfg.sr_enable;
    cfg.sr_idle      = 32'd40;
    cfg.upd_interval = (target == M_UPD_CTL) ? 32'd50 : 32'd0;
    ctl_ack_never    = 1'b1;
    for (int pc = 0; pc < NUM_PC; pc++) p_ready[pc] = 100;
    start(cfg);
    env_idle();

    // offers that must stay open are never taken
    if (target inside {M_PDE, M_SR_PREA, M_MRS_PREA}) begin
      p_ready[0] = 0;
      p_ready[1] = 0;
    end
    case (target)
      M_DRAIN, M_QUIESCE, M_UPD_PHY: begin
        ref_due_i     = (target == M_DRAIN) ? '1 : '0;
        port_idle_i   = (target == M_QUIESCE) ? '0 : '1;
        phy_upd_req_i = 1'b1;
      end
      M_MRS_PREA, M_MRS: ret_mrs_valid_i = 1'b1;
      default: ;
    endcase
    case (target)
      M_PDX:   wait_state(M_PD, "setup");
      M_SRX:   wait_state(M_SR, "setup");
      M_SRE:   wait_state(M_SR_PREA, "setup");
      M_MRS:   wait_state(M_MRS_PREA, "setup");
      default: wait_state(target, "reset target");
    endcase
    p_ready[0] = 0;
    p_ready[1] = 0;
    if (target inside {M_PDX, M_SRX}) queue_empty_i = '0;
    wait_state(target, "reset target");
    run($urandom_range(3));
    if (m_state != target) fail($sformatf("left %s before the reset", target.name()));
    do_reset($urandom_range(4, 1));
    env_idle();
    p_ready[0] = 60;
    p_ready[1] = 60;
    run(5);
    if (sched_enable_o != '0 || state_o != PWR_ACTIVE || self_refresh_o != '0) begin
      fail("unit not waiting for init after reset");
    end
    init_done_i = 1'b1;
    run(60);
    ctl_ack_never = 1'b0;
    env_busy();
    run(30);
  endtask

  // a parity recovery in progress holds off every step
  task automatic test_recovery_holds();
    cfg_power_t cfg;
    cfg = base_cfg();
    start(cfg);
    env_idle();
    recovering_i[1] = 1'b1;
    run(int'(cfg.pd_idle) * 3);
    if (sched_enable_o != '1 || cmd_valid_o != '0) fail("power-down started during a recovery");
    phy_upd_req_i   = 1'b1;
    ret_mrs_valid_i = 1'b1;
    run(40);
    if (host_block_o != '0 || phy_upd_ack_o) fail("update or MRS started during a recovery");
    recovering_i = '0;
    wait_state(M_MRS, "MRS after the recovery");
    wait_state(M_UPD_PHY, "update after the recovery");
    phy_upd_req_i = 1'b0;
    wait_state(M_ACTIVE, "active");
    run(20);
  endtask

  // random inputs against the model
  task automatic test_random(int cycles);
    cfg_power_t cfg;
    cfg              = base_cfg();
    cfg.pd_enable    = 1'($urandom_range(1));
    cfg.sr_enable    = 1'($urandom_range(1));
    cfg.pd_idle      = 16'($urandom_range(12));
    cfg.sr_idle      = 32'($urandom_range(150));
    cfg.upd_window   = 16'($urandom_range(30));
    cfg.upd_interval = ($urandom_range(2) == 0) ? 32'd0 : 32'($urandom_range(400, 60));
    ctl_ack_delay    = $urandom_range(6);
    ctl_ack_hold     = $urandom_range(6);
    ctl_ack_never    = ($urandom_range(4) == 0);
    start(cfg);
    for (int pc = 0; pc < NUM_PC; pc++) p_ready[pc] = $urandom_range(100, 10);
    env_idle();
    scrub_on      = ($urandom_range(2) != 0);
    scrub_gap     = $urandom_range(200, 1);
    auto_mrs_drop = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if ($urandom_range(40) == 0) queue_empty_i[pc] = !queue_empty_i[pc];
        if ($urandom_range(60) == 0) ref_due_i[pc] = !ref_due_i[pc];
        if (ref_urgent_i[pc] ? $urandom_range(20) == 0 : $urandom_range(400) == 0) begin
          ref_urgent_i[pc] = !ref_urgent_i[pc];
        end
        if ($urandom_range(8) == 0) port_idle_i[pc] = !port_idle_i[pc] || queue_empty_i[pc];
        if ($urandom_range(300) == 0) recovering_i[pc] = 1'b1;
        else if ($urandom_range(10) == 0) recovering_i[pc] = 1'b0;
        if ($urandom_range(80) == 0) dlq_empty_i[pc] = !dlq_empty_i[pc];
        if ($urandom_range(50) == 0) dlq_soon_i[pc] = !dlq_soon_i[pc] && !dlq_empty_i[pc];
        if ($urandom_range(30) == 0) sb_idle_i[pc] = !sb_idle_i[pc];
      end
      if ($urandom_range(300) == 0) wheel_wake_i = !wheel_wake_i;
      if ($urandom_range(400) == 0) phy_upd_req_i = !phy_upd_req_i;
      if (!ret_mrs_valid_i && $urandom_range(1500) == 0) begin
        ret_mrs_valid_i = 1'b1;
        ret_mrs_value_i = 8'($urandom());
      end
      if ($urandom_range(3000) == 0) cfg_i.pd_enable = !cfg_i.pd_enable;
      if ($urandom_range(3000) == 0) cfg_i.sr_enable = !cfg_i.sr_enable;
      cycle();
    end
    auto_mrs_drop = 1'b0;
    ctl_ack_never = 1'b0;
    scrub_on      = 1'b0;
  endtask

  int visits[M_MRS+1];

  always @(negedge clk_i) if (rst_ni) visits[int'(m_state)]++;

  initial begin
    cfg_i              = base_cfg();
    init_done_i        = 1'b0;
    banks_closed_i     = '0;
    cmd_ready_i        = '0;
    ctl_upd_ack_i      = 1'b0;
    ret_mrs_value_i    = '0;
    auto_mrs_drop      = 1'b1;
    ctl_ack_delay      = 2;
    ctl_ack_hold       = 3;
    ctl_ack_never      = 1'b0;
    ctl_rises          = 0;
    ack_rises          = 0;
    mrs_done_seen      = 0;
    overruns_seen      = 0;
    resyncs_seen       = 0;
    ack_prev           = 1'b0;
    ctl_prev           = 1'b0;
    ack_high_run       = 0;
    ack_rise_cycle     = 0;
    mrs_drop_next      = 1'b0;
    scrub_on           = 1'b0;
    scrub_gap          = 50;
    scrub_pc           = 0;
    scrub_offers       = 0;
    scrub_queued_count = 0;
    env_idle();
    scrub_reset();
    model_reset();
    dev_reset_counts();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      p_ready[pc]   = 100;
      dev[pc]       = DEV_ACTIVE;
      prea_seen[pc] = 1'b0;
    end

    for (int trigger = 0; trigger < 7; trigger++) begin
      for (int pc = 0; pc < NUM_PC; pc++) p_ready[pc] = $urandom_range(100, 20);
      test_power_down(trigger);
    end
    for (int trigger = 0; trigger < 6; trigger++) begin
      for (int pc = 0; pc < NUM_PC; pc++) p_ready[pc] = $urandom_range(100, 20);
      test_self_refresh(trigger, trigger[0]);
    end
    test_pd_between_refreshes(24, 10);
    test_pd_between_refreshes(49, 14);
    test_pd_between_refreshes(98, 20);
    test_sr_held_by_deadlines();
    test_sr_with_scrub(1'b0);
    test_sr_with_scrub(1'b1);
    test_update_drain();
    test_update_overrun(25);
    test_update_overrun(0);
    test_update_urgent();
    test_ctl_updates(200, 1'b0);
    test_ctl_updates(150, 1'b1);
    test_mrs();
    test_recovery_holds();
    for (int s = M_PDE; s <= M_MRS; s++) test_reset_in(model_state_e'(s));
    for (int i = 0; i < 6; i++) test_random(20000);

    $display("FIGURE entries completed after a pause %0d", m_pause_kept);
    $display("FIGURE checks %0d pde %0d pdx %0d sre %0d srx %0d prea %0d mrs %0d", checks,
             pde_count[0] + pde_count[1], pdx_count[0] + pdx_count[1], sre_count[0] + sre_count[1],
             srx_count[0] + srx_count[1], prea_count[0] + prea_count[1],
             mrs_count[0] + mrs_count[1]);
    $display("FIGURE acks %0d ctl_updates %0d overruns %0d resyncs %0d mrs_done %0d", ack_rises,
             ctl_rises, overruns_seen, resyncs_seen, mrs_done_seen);
    for (int s = M_INIT; s <= M_MRS; s++) begin
      model_state_e state;
      state = model_state_e'(s);
      $display("FIGURE state %s cycles %0d", state.name(), visits[s]);
      if (visits[s] == 0) fail($sformatf("state %s never visited", state.name()));
    end
    if (errors == 0 && checks > 100000 && overruns_seen > 2 && resyncs_seen > 5 && ctl_rises > 10)
        begin
      $display("PASSED");
    end else begin
      $display("FAILED with %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
