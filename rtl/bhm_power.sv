`include "bhm_assert.svh"

module bhm_power
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_power_t cfg_i,
    input logic       init_done_i,

    // pseudo channel state
    input logic [NUM_PC-1:0] queue_empty_i,
    input logic [NUM_PC-1:0] host_empty_i,
    input logic [NUM_PC-1:0] ref_due_i,
    input logic [NUM_PC-1:0] ref_urgent_i,
    input logic [NUM_PC-1:0] banks_closed_i,
    input logic [NUM_PC-1:0] port_idle_i,
    input logic [NUM_PC-1:0] recovering_i,
    input logic [NUM_PC-1:0] dlq_empty_i,
    input logic [NUM_PC-1:0] dlq_soon_i,
    input logic [NUM_PC-1:0] sb_idle_i,
    input logic              wheel_wake_i,

    // patrol scrub walker
    input  logic scrub_idle_i,
    output logic scrub_hold_o,

    // mode-register write for the retention unit
    input  logic       ret_mrs_valid_i,
    input  logic [7:0] ret_mrs_value_i,
    output logic       ret_mrs_done_o,

    // control of the pseudo channels
    output logic     [NUM_PC-1:0] sched_enable_o,
    output logic     [NUM_PC-1:0] host_block_o,
    output logic     [NUM_PC-1:0] self_refresh_o,
    output logic     [NUM_PC-1:0] cmd_valid_o,
    output row_cmd_t [NUM_PC-1:0] cmd_o,
    input  logic     [NUM_PC-1:0] cmd_ready_i,
    output logic                  sb_resync_o,

    // PHY and controller updates
    input  logic phy_upd_req_i,
    output logic phy_upd_ack_o,
    output logic ctl_upd_req_o,
    input  logic ctl_upd_ack_i,

    output pwr_state_e state_o,
    output logic       upd_overrun_o
);

  localparam int unsigned PD_COUNT_W = 16;
  localparam int unsigned SR_COUNT_W = 32;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned SB_QUIET = 2;

  typedef enum logic [3:0] {
    ST_INIT     = 4'd0,
    ST_ACTIVE   = 4'd1,
    ST_PDE      = 4'd2,
    ST_PD       = 4'd3,
    ST_PDX      = 4'd4,
    ST_SR_PREA  = 4'd5,
    ST_SRE      = 4'd6,
    ST_SR       = 4'd7,
    ST_SRX      = 4'd8,
    ST_DRAIN    = 4'd9,
    ST_QUIESCE  = 4'd10,
    ST_UPD_PHY  = 4'd11,
    ST_UPD_CTL  = 4'd12,
    ST_MRS_PREA = 4'd13,
    ST_MRS      = 4'd14
  } state_e;

  typedef enum logic [1:0] {
    DRAIN_PHY = 2'd0,
    DRAIN_CTL = 2'd1,
    DRAIN_MRS = 2'd2
  } drain_e;

  state_e                                state_q;
  state_e                                state_d;
  drain_e                                drain_q;
  drain_e                                drain_d;
  row_cmd_t                              cmd_q;
  row_cmd_t                              cmd_d;
  logic     [    NUM_PC-1:0]             taken_q;
  logic     [    NUM_PC-1:0]             taken_d;
  logic                                  pause_q;
  logic                                  pause_d;
  logic                                  to_sr_q;
  logic                                  to_sr_d;
  logic                                  scrub_hold_q;
  logic                                  scrub_hold_d;
  logic     [    NUM_PC-1:0]             self_refresh_q;
  logic     [    NUM_PC-1:0]             self_refresh_d;
  logic                                  resync_q;
  logic                                  resync_d;
  logic                                  mrs_done_q;
  logic                                  mrs_done_d;
  logic                                  overrun_q;
  logic                                  overrun_d;
  logic                                  phy_stale_q;
  logic                                  phy_stale_d;
  logic                                  ctl_due_q;
  logic                                  ctl_due_d;
  logic                                  ctl_ack_seen_q;
  logic                                  ctl_ack_seen_d;
  logic     [PD_COUNT_W-1:0]             pd_count_q;
  logic     [PD_COUNT_W-1:0]             pd_count_d;
  logic     [SR_COUNT_W-1:0]             sr_count_q;
  logic     [SR_COUNT_W-1:0]             sr_count_d;
  logic     [  WINDOW_W-1:0]             window_q;
  logic     [  WINDOW_W-1:0]             window_d;
  logic     [INTERVAL_W-1:0]             interval_q;
  logic     [INTERVAL_W-1:0]             interval_d;
  logic     [  SB_QUIET-1:0][NUM_PC-1:0] sb_idle_q;

  // thresholds are registered from the settings to keep the subtractions off the
  // sequencing paths, so a new setting takes effect a cycle later
  logic     [PD_COUNT_W-1:0]             pd_limit_q;
  logic     [SR_COUNT_W-1:0]             sr_limit_q;
  logic     [  WINDOW_W-1:0]             window_limit_q;
  logic     [INTERVAL_W-1:0]             interval_limit_q;
  logic                                  interval_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_limit_q       <= '0;
      sr_limit_q       <= '0;
      window_limit_q   <= '0;
      interval_limit_q <= '0;
      interval_on_q    <= 1'b0;
    end else begin
      pd_limit_q       <= (cfg_i.pd_idle == '0) ? '0 : cfg_i.pd_idle - 1'b1;
      sr_limit_q       <= (cfg_i.sr_idle == '0) ? '0 : cfg_i.sr_idle - 1'b1;
      window_limit_q   <= (cfg_i.upd_window == '0) ? '0 : cfg_i.upd_window - 1'b1;
      interval_limit_q <= cfg_i.upd_interval - 1'b1;
      interval_on_q    <= cfg_i.upd_interval != '0;
    end
  end

  // channel conditions
  logic any_recovering;
  logic host_idle;
  logic dlq_idle;
  logic sb_quiet;
  logic phy_pending;
  logic mrs_pending;
  logic request;
  logic pd_quiet;
  logic pd_idle_now;
  logic sr_ready;
  logic pd_start;
  logic sr_pending;
  logic sr_start;
  logic pd_wake;
  logic sr_wake;
  logic window_done;
  logic interval_done;
  logic ref_urgent;

  // a frame that has just ended may not have reached its deadline queue yet, so the
  // receivers must have been idle for a few cycles before self-refresh is entered
  assign sb_quiet = &{sb_idle_i, sb_idle_q};

  assign any_recovering = recovering_i != '0;
  assign host_idle = &queue_empty_i;
  assign dlq_idle = &dlq_empty_i;
  assign phy_pending = phy_upd_req_i && !phy_stale_q;
  assign mrs_pending = ret_mrs_valid_i && !mrs_done_q;
  assign request = phy_pending || ctl_due_q || mrs_pending || wheel_wake_i;

  assign pd_quiet = host_idle && dlq_idle && ref_due_i == '0 && !any_recovering && !request;
  assign pd_idle_now = pd_quiet && &port_idle_i;
  assign sr_ready = dlq_idle && sb_quiet;

  assign pd_start = cfg_i.pd_enable && pd_idle_now && pd_count_q >= pd_limit_q;
  assign sr_pending = cfg_i.sr_enable && &host_empty_i && !request && sr_ready &&
      sr_count_q >= sr_limit_q && !any_recovering;

  // The walker is held from the cycle after the entry becomes pending. An entry it had
  // already loaded is still offered and queued, so the entry waits for the offer and for
  // the scrub entries and write-backs in the queues to drain.
  assign sr_start = sr_pending && host_idle && scrub_hold_q && scrub_idle_i;

  assign pd_wake = !host_idle || ref_due_i != '0 || !dlq_idle || request || !cfg_i.pd_enable;
  assign sr_wake = !host_idle || !dlq_idle || request || !cfg_i.sr_enable;

  assign ref_urgent = ref_urgent_i != '0;
  assign window_done = window_q >= window_limit_q;
  assign interval_done = state_q != ST_INIT && interval_on_q && interval_q >= interval_limit_q;

  // Maintenance command offer, one command to both pseudo channels. A scheduler reports its
  // take from its command register, a cycle after the offer it took. An entry is therefore
  // withdrawn only after a cycle without an offer, in which the takes of the last offer
  // arrive, and once either pseudo channel has taken it the entry is completed on both.
  logic offering;
  logic [NUM_PC-1:0] take;
  logic all_taken;
  logic none_taken;
  logic withdraw;
  logic leave;

  assign offering = state_q inside {ST_PDE, ST_PDX, ST_SR_PREA, ST_SRE, ST_SRX, ST_MRS_PREA, ST_MRS};
  assign take = cmd_ready_i;
  assign cmd_valid_o = (offering && !pause_q) ? ~(taken_q | take) : '0;
  assign all_taken = &(taken_q | take);
  assign none_taken = taken_q == '0 && take == '0;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_cmd
    assign cmd_o[pc] = cmd_q;
  end

  function automatic row_cmd_t make_cmd(row_op_e op);
    row_cmd_t cmd;
    cmd    = '0;
    cmd.op = op;
    return cmd;
  endfunction

  // sequence
  always_comb begin
    state_d        = state_q;
    drain_d        = drain_q;
    cmd_d          = cmd_q;
    taken_d        = taken_q | take;
    to_sr_d        = to_sr_q;
    resync_d       = 1'b0;
    mrs_done_d     = 1'b0;
    overrun_d      = 1'b0;
    phy_stale_d    = phy_stale_q && phy_upd_req_i;
    ctl_due_d      = ctl_due_q || interval_done;
    ctl_ack_seen_d = 1'b0;
    withdraw       = 1'b0;
    pause_d        = 1'b0;
    leave          = 1'b0;

    unique case (state_q)
      ST_INIT: begin
        if (init_done_i) state_d = ST_ACTIVE;
      end

      ST_ACTIVE: begin
        taken_d = '0;
        if (!any_recovering) begin
          if (mrs_pending) begin
            drain_d = DRAIN_MRS;
            state_d = ST_DRAIN;
          end else if (phy_pending) begin
            drain_d = DRAIN_PHY;
            state_d = ST_DRAIN;
          end else if (ctl_due_q) begin
            drain_d = DRAIN_CTL;
            state_d = ST_DRAIN;
          end else if (sr_pending) begin
            if (sr_start) begin
              cmd_d   = make_cmd(ROW_PREA);
              state_d = ST_SR_PREA;
            end
          end else if (pd_start) begin
            cmd_d   = make_cmd(ROW_PDE);
            state_d = ST_PDE;
          end
        end
      end

      // power-down
      ST_PDE: begin
        if (all_taken) begin
          state_d = ST_PD;
        end else if (pd_wake && none_taken) begin
          leave = 1'b1;
        end
      end

      ST_PD: begin
        taken_d = '0;
        if (sr_start || (pd_wake && !any_recovering)) begin
          to_sr_d = sr_start;
          cmd_d   = make_cmd(ROW_PDX);
          state_d = ST_PDX;
        end
      end

      ST_PDX: begin
        if (all_taken) begin
          taken_d = '0;
          if (to_sr_q && sr_start) begin
            cmd_d   = make_cmd(ROW_PREA);
            state_d = ST_SR_PREA;
          end else begin
            state_d = ST_ACTIVE;
          end
        end
      end

      // self-refresh, abandoned on a wake until a pseudo channel has taken a command
      ST_SR_PREA: begin
        if (all_taken) begin
          taken_d = '0;
          cmd_d   = make_cmd(ROW_SRE);
          state_d = ST_SRE;
        end else if ((sr_wake || !sr_ready) && none_taken) begin
          leave = 1'b1;
        end
      end

      ST_SRE: begin
        if (all_taken) begin
          state_d = ST_SR;
        end else if ((sr_wake || !sr_ready) && none_taken) begin
          leave = 1'b1;
        end
      end

      ST_SR: begin
        taken_d = '0;
        if (sr_wake && !any_recovering) begin
          cmd_d   = make_cmd(ROW_SRX);
          state_d = ST_SRX;
        end
      end

      ST_SRX: begin
        if (all_taken) begin
          resync_d = 1'b1;
          state_d  = ST_ACTIVE;
        end
      end

      // updates and the mode-register write first stop host commands
      ST_DRAIN: begin
        if (drain_q == DRAIN_PHY && !phy_upd_req_i) begin
          state_d = ST_ACTIVE;
        end else if (drain_q == DRAIN_MRS) begin
          if (&port_idle_i && !any_recovering) begin
            cmd_d   = make_cmd(ROW_PREA);
            state_d = ST_MRS_PREA;
          end
        end else if (ref_due_i == '0 && !ref_urgent && dlq_soon_i == '0 && !any_recovering) begin
          state_d = ST_QUIESCE;
        end
      end

      // a refresh that turns urgent before the window opens is issued first
      ST_QUIESCE: begin
        if (drain_q == DRAIN_PHY && !phy_upd_req_i) begin
          state_d = ST_ACTIVE;
        end else if (ref_urgent) begin
          state_d = ST_DRAIN;
        end else if (&port_idle_i && !any_recovering) begin
          state_d = (drain_q == DRAIN_PHY) ? ST_UPD_PHY : ST_UPD_CTL;
        end
      end

      // Both windows also close as an overrun once refresh turns urgent on either pseudo
      // channel. The refreshes owed meanwhile then still fit the postponement at any rate.
      ST_UPD_PHY: begin
        if (!phy_upd_req_i) begin
          state_d = ST_ACTIVE;
        end else if (window_done || ref_urgent) begin
          overrun_d   = 1'b1;
          phy_stale_d = 1'b1;
          state_d     = ST_ACTIVE;
        end
      end

      ST_UPD_CTL: begin
        ctl_ack_seen_d = ctl_ack_seen_q || ctl_upd_ack_i;
        ctl_due_d      = ctl_due_q;
        if (ctl_ack_seen_q && !ctl_upd_ack_i) begin
          ctl_due_d = 1'b0;
          state_d   = ST_ACTIVE;
        end else if (window_done || ref_urgent) begin
          overrun_d = 1'b1;
          ctl_due_d = 1'b0;
          state_d   = ST_ACTIVE;
        end
      end

      // retention mode register
      ST_MRS_PREA: begin
        if (all_taken) begin
          taken_d         = '0;
          cmd_d           = make_cmd(ROW_MRS);
          cmd_d.bank[3:0] = RET_MR;
          cmd_d.row[7:0]  = ret_mrs_value_i;
          state_d         = ST_MRS;
        end
      end

      ST_MRS: begin
        if (all_taken) begin
          mrs_done_d = 1'b1;
          state_d    = ST_ACTIVE;
        end
      end

      default: state_d = ST_INIT;
    endcase

    // an entry that nobody took is withdrawn after a cycle without an offer
    if (leave) begin
      pause_d = !pause_q;
      if (pause_q) begin
        withdraw = 1'b1;
        state_d  = ST_ACTIVE;
      end
    end

    // an interval that ends during a controller update is merged into it
    if (drain_q == DRAIN_CTL && state_q inside {ST_DRAIN, ST_QUIESCE}) ctl_due_d = ctl_due_q;
  end

  // scrub hold, while the entry is pending and from its start to the last SRX
  always_comb begin
    scrub_hold_d = sr_pending && state_q inside {ST_ACTIVE, ST_PD};
    if (state_d inside {ST_SR_PREA, ST_SRE, ST_SR, ST_SRX}) scrub_hold_d = 1'b1;
    if (state_d == ST_PDX && to_sr_d) scrub_hold_d = 1'b1;
  end

  // self-refresh is reported from each SRE to its SRX
  always_comb begin
    self_refresh_d = self_refresh_q;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      if (take[pc] && cmd_q.op == ROW_SRE) self_refresh_d[pc] = 1'b1;
      if (take[pc] && cmd_q.op == ROW_SRX) self_refresh_d[pc] = 1'b0;
    end
  end

  // An update window stays open under the same terms that keep its state in the sequence,
  // taken here from the state register alone to keep the idle inputs off the window count.
  logic window_stay;

  always_comb begin
    unique case (state_q)
      ST_UPD_PHY: window_stay = phy_upd_req_i && !window_done && !ref_urgent;
      ST_UPD_CTL: window_stay = !(ctl_ack_seen_q && !ctl_upd_ack_i) && !window_done && !ref_urgent;
      default: window_stay = 1'b0;
    endcase
  end

  // idle counters and the update timers
  always_comb begin
    // A busy command port alone holds the power-down count. With every queue empty only the
    // refresh engine issues commands, and its pull-ins come every bank interval, which at 2X
    // and above is shorter than the reset idle limit, so a restart would keep an idle channel
    // out of power-down.
    pd_count_d = '0;
    if (state_q == ST_ACTIVE && pd_idle_now) begin
      pd_count_d = (pd_count_q == '1) ? pd_count_q : pd_count_q + 1'b1;
    end else if (state_q == ST_ACTIVE && pd_quiet) begin
      pd_count_d = pd_count_q;
    end

    // only host lines restart the self-refresh count, so that scrub entries, refreshes,
    // deadline entries and updates cannot hold it off for ever
    sr_count_d = '0;
    if (state_q != ST_INIT && &host_empty_i) begin
      sr_count_d = (sr_count_q == '1) ? sr_count_q : sr_count_q + 1'b1;
    end

    window_d = '0;
    if (window_stay) begin
      window_d = (window_q == '1) ? window_q : window_q + 1'b1;
    end

    interval_d = '0;
    if (state_q != ST_INIT && interval_on_q && !interval_done) begin
      interval_d = interval_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_INIT;
      drain_q        <= DRAIN_PHY;
      cmd_q          <= '0;
      taken_q        <= '0;
      pause_q        <= 1'b0;
      to_sr_q        <= 1'b0;
      scrub_hold_q   <= 1'b0;
      self_refresh_q <= '0;
      resync_q       <= 1'b0;
      mrs_done_q     <= 1'b0;
      overrun_q      <= 1'b0;
      phy_stale_q    <= 1'b0;
      ctl_due_q      <= 1'b0;
      ctl_ack_seen_q <= 1'b0;
      pd_count_q     <= '0;
      sr_count_q     <= '0;
      window_q       <= '0;
      interval_q     <= '0;
      sb_idle_q      <= '0;
    end else begin
      state_q        <= state_d;
      drain_q        <= drain_d;
      cmd_q          <= cmd_d;
      taken_q        <= taken_d;
      pause_q        <= pause_d;
      to_sr_q        <= to_sr_d;
      scrub_hold_q   <= scrub_hold_d;
      self_refresh_q <= self_refresh_d;
      resync_q       <= resync_d;
      mrs_done_q     <= mrs_done_d;
      overrun_q      <= overrun_d;
      phy_stale_q    <= phy_stale_d;
      ctl_due_q      <= ctl_due_d;
      ctl_ack_seen_q <= ctl_ack_seen_d;
      pd_count_q     <= pd_count_d;
      sr_count_q     <= sr_count_d;
      window_q       <= window_d;
      interval_q     <= interval_d;
      sb_idle_q      <= {sb_idle_q[SB_QUIET-2:0], sb_idle_i};
    end
  end

  // outputs
  logic scheduling;
  logic blocking;

  assign scheduling = state_q inside {ST_ACTIVE, ST_DRAIN};
  assign blocking = state_q inside {ST_DRAIN, ST_QUIESCE, ST_UPD_PHY, ST_UPD_CTL};

  assign sched_enable_o = {NUM_PC{scheduling}};
  assign host_block_o   = {NUM_PC{blocking}};
  assign self_refresh_o = self_refresh_q;
  assign sb_resync_o    = resync_q;
  assign scrub_hold_o   = scrub_hold_q;
  assign ret_mrs_done_o = mrs_done_q;
  assign phy_upd_ack_o  = state_q == ST_UPD_PHY;
  assign ctl_upd_req_o  = state_q == ST_UPD_CTL;
  assign upd_overrun_o  = overrun_q;

  always_comb begin
    unique case (state_q)
      ST_PD, ST_PDX: state_o = PWR_PD;
      ST_SR, ST_SRX: state_o = PWR_SR;
      default:       state_o = PWR_ACTIVE;
    endcase
  end

  `BHM_ASSERT_KNOWN(StateKnown, state_q)
  `BHM_ASSERT_KNOWN(ReadyKnown, cmd_ready_i)
  `BHM_ASSERT(NoScheduleBeforeInit, !init_done_i |-> sched_enable_o == '0 && cmd_valid_o == '0)
  `BHM_ASSERT(OfferOnlyWhileDisabled, cmd_valid_o != '0 |-> sched_enable_o == '0)
  // before init done the ready of the shared path answers the initialization sequencer
  `BHM_ASSERT(TakeOnlyOffered, init_done_i && $past(init_done_i) |-> (cmd_ready_i & ~$past
                               (cmd_valid_o)) == '0)
  `BHM_ASSERT(AckOnlyStopped, phy_upd_ack_o || ctl_upd_req_o |-> sched_enable_o == '0)
  `BHM_ASSERT(AckStartsIdle, $rose(phy_upd_ack_o) || $rose(ctl_upd_req_o) |-> $past(&port_idle_i))
  `BHM_ASSERT(NotBothWindows, !(phy_upd_ack_o && ctl_upd_req_o))
  `BHM_ASSERT(WindowEndsAtUrgentRefresh,
              (phy_upd_ack_o || ctl_upd_req_o) && ref_urgent |=> !(phy_upd_ack_o || ctl_upd_req_o))
  `BHM_ASSERT(WindowOpensWithoutUrgentRefresh, $rose(phy_upd_ack_o) || $rose(ctl_upd_req_o)
                                               |-> !$past(ref_urgent))
  `BHM_ASSERT(PulsesAreSingle,
              resync_q || mrs_done_q || overrun_q |=> !(resync_q || mrs_done_q || overrun_q))
  `BHM_ASSERT(CmdParityZero, cmd_q.par == 1'b0)
  `BHM_ASSERT(HostLinesInQueue, (~host_empty_i & queue_empty_i) == '0)
  `BHM_ASSERT(ScrubHeldInEntry,
              state_q inside {ST_SR_PREA, ST_SRE, ST_SR, ST_SRX} |-> scrub_hold_q && scrub_idle_i)
  `BHM_ASSERT(NoPowerDownWhilePending, state_q == ST_ACTIVE && sr_pending |-> state_d != ST_PDE)
  `BHM_ASSERT(NoPowerDownWhileRefreshDue,
              state_q == ST_ACTIVE && ref_due_i != '0 |-> state_d != ST_PDE)
  `BHM_ASSERT(ExitWhenRefreshDue,
              state_q == ST_PD && ref_due_i != '0 && !any_recovering |=> state_q == ST_PDX)
  `BHM_ASSERT(
      EntryLeftWhenRefreshDue,
      state_q == ST_PDE && ref_due_i != '0 && none_taken && pause_q |=> state_q == ST_ACTIVE)

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    `BHM_ASSERT(
        ValidHeldUntilTaken,
        cmd_valid_o[pc] && !pause_d ##1 !cmd_ready_i[pc] |-> cmd_valid_o[pc] && $stable(cmd_o[pc]))
    `BHM_ASSERT(ClosedForSreAndMrs,
                take[pc] && cmd_q.op inside {ROW_SRE, ROW_MRS} |-> banks_closed_i[pc])
    `BHM_ASSERT(SelfRefreshOnlyInEntry,
                self_refresh_q[pc] |-> state_q inside {ST_SRE, ST_SR, ST_SRX})
    `BHM_COVER(ChannelsTakeApart, offering && taken_q[pc] && !all_taken)
  end

  `BHM_COVER(PowerDown, state_q == ST_PD)
  `BHM_COVER(SelfRefresh, state_q == ST_SR)
  `BHM_COVER(EntryWithdrawn, withdraw)
  `BHM_COVER(EntryCompletedAfterPause, pause_q && !none_taken)
  `BHM_COVER(EntryWaitsForScrubOffer, sr_pending && scrub_hold_q && !scrub_idle_i)
  `BHM_COVER(Overrun, overrun_q)
  `BHM_COVER(CountHeldByPort,
             state_q == ST_ACTIVE && pd_quiet && !(&port_idle_i) && pd_count_q != '0)
  `BHM_ASSERT(WindowStayMatches,
              window_stay == (state_q inside {ST_UPD_PHY, ST_UPD_CTL} && state_d == state_q))
  `BHM_COVER(WindowClosedByRefresh, (phy_upd_ack_o || ctl_upd_req_o) && ref_urgent && !window_done)

endmodule
