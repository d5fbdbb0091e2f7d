`include "bhm_assert.svh"

module bhm_init
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        phy_init_done_i,
    input cfg_init_t   cfg_init_i,
    input cfg_timing_t cfg_timing_i,

    // refresh busy of each pseudo channel and the busy limit, for a refresh that the device
    // still runs from before the reset
    input logic [NUM_PC-1:0] dev_busy_i,
    input logic [      15:0] busy_limit_i,

    // one command offered to both pseudo channels
    output logic     [NUM_PC-1:0] cmd_valid_o,
    output row_cmd_t [NUM_PC-1:0] cmd_o,
    input  logic     [NUM_PC-1:0] cmd_ready_i,

    output logic              par_clear_o,
    output logic              init_done_o,
    // copies of the done flag, one per pseudo channel
    output logic [NUM_PC-1:0] pc_done_o
);

  localparam int unsigned STEP_W = $clog2(INIT_STEPS + 1);
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned RFC_W = 10;

  typedef enum logic [2:0] {
    ST_PHY_WAIT  = 3'd0,
    ST_PAR_CLEAR = 3'd1,
    ST_ISSUE     = 3'd2,
    ST_WAIT      = 3'd3,
    ST_STEP      = 3'd4,
    ST_DONE      = 3'd5,
    ST_REF_END   = 3'd6
  } state_e;

  state_e                  state_q;
  state_e                  state_d;
  row_cmd_t                cmd_q;
  row_cmd_t                cmd_d;
  logic       [NUM_PC-1:0] taken_q;
  logic       [NUM_PC-1:0] taken_d;
  logic       [STEP_W-1:0] step_q;
  logic       [STEP_W-1:0] step_d;
  logic       [WAIT_W-1:0] wait_q;
  logic       [WAIT_W-1:0] wait_d;

  // Cycles since the reset, saturating, and dev_busy_i registered. A refresh issued before
  // the reset has ended once the larger of tRFC and tRFCpb has passed since the reset and
  // busy is low, or busy_limit cycles later.
  logic       [ RFC_W-1:0] since_q;
  logic       [ RFC_W-1:0] since_d;
  logic       [NUM_PC-1:0] busy_q;
  logic       [ RFC_W-1:0] rfc_wait;
  logic                    rfc_passed;
  logic                    busy_any;

  // The outputs are decoded from the next state into their own flops. The done flag goes to
  // many units, and each pseudo channel takes a copy of its own to keep that fanout off its
  // refresh engine and scheduler. The copies are marked to keep, because synthesis otherwise
  // joins equal registers.
  logic                    issue_q;
  logic                    clear_q;
  logic                    done_q;
  (* keep *)
  logic       [NUM_PC-1:0] pc_done_q;

  // step limit and exit wait
  logic       [STEP_W-1:0] step_limit;
  logic       [WAIT_W-1:0] exit_wait;
  init_step_t              step;

  assign step_limit = (cfg_init_i.step_count > 5'(INIT_STEPS)) ? STEP_W'(INIT_STEPS) :
                                                                 STEP_W'(cfg_init_i.step_count);
  assign exit_wait = (WAIT_W'(cfg_timing_i.txp) > WAIT_W'(cfg_timing_i.txs)) ?
                     WAIT_W'(cfg_timing_i.txp) : WAIT_W'(cfg_timing_i.txs);
  assign step = cfg_init_i.steps[step_q[STEP_W-2:0]];
  assign rfc_wait = (cfg_timing_i.trfc > cfg_timing_i.trfcpb) ? cfg_timing_i.trfc :
                                                                cfg_timing_i.trfcpb;
  assign rfc_passed = since_q >= rfc_wait;
  assign busy_any = busy_q != '0;
  assign since_d = (since_q != '1) ? since_q + 1'b1 : since_q;

  // only the exit and refresh times are read
  logic unused_timing;

  assign unused_timing = ^cfg_timing_i;

  function automatic row_cmd_t make_cmd(row_op_e op);
    row_cmd_t cmd;
    cmd    = '0;
    cmd.op = op;
    return cmd;
  endfunction

  function automatic row_cmd_t step_cmd(init_op_e op, logic [3:0] mr, logic [7:0] value);
    row_cmd_t cmd;
    cmd = '0;
    unique case (op)
      INIT_MRS: begin
        cmd.op        = ROW_MRS;
        cmd.bank[3:0] = mr;
        cmd.row[7:0]  = value;
      end
      INIT_PREA: cmd.op = ROW_PREA;
      default:   cmd.op = ROW_REF;
    endcase
    return cmd;
  endfunction

  // handshakes
  assign cmd_valid_o = issue_q ? ~taken_q : '0;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_cmd
    assign cmd_o[pc] = cmd_q;
  end

  assign par_clear_o = clear_q;
  assign init_done_o = done_q;
  assign pc_done_o   = pc_done_q;

  // sequence
  always_comb begin
    state_d = state_q;
    cmd_d   = cmd_q;
    taken_d = taken_q;
    step_d  = step_q;
    wait_d  = wait_q;

    unique case (state_q)
      ST_PHY_WAIT: begin
        if (phy_init_done_i) state_d = ST_PAR_CLEAR;
      end

      ST_PAR_CLEAR: begin
        wait_d  = busy_limit_i;
        state_d = ST_REF_END;
      end

      // A reset can come while the device runs a refresh, which busy may hold past tRFC, so
      // no command is issued before it has ended. The busy limit is counted once tRFC has
      // passed, and a refresh that reaches it is taken as ended.
      ST_REF_END: begin
        if (rfc_passed) begin
          if (!busy_any || wait_q == '0) begin
            // a reset can find the device in power-down or self-refresh
            cmd_d   = make_cmd(ROW_PDX);
            taken_d = '0;
            state_d = ST_ISSUE;
          end else begin
            wait_d = wait_q - 1'b1;
          end
        end
      end

      ST_ISSUE: begin
        taken_d = taken_q | (cmd_valid_o & cmd_ready_i);
        if (&taken_d) begin
          unique case (cmd_q.op)
            ROW_PDX: begin
              cmd_d   = make_cmd(ROW_SRX);
              taken_d = '0;
            end
            ROW_SRX: begin
              wait_d  = exit_wait;
              state_d = ST_WAIT;
            end
            // the wait of a command step, counted from the next cycle
            default: begin
              if (wait_q == '0) begin
                state_d = ST_STEP;
              end else begin
                wait_d  = wait_q - 1'b1;
                state_d = ST_WAIT;
              end
            end
          endcase
        end
      end

      ST_WAIT: begin
        if (wait_q == '0) begin
          state_d = ST_STEP;
        end else begin
          wait_d = wait_q - 1'b1;
        end
      end

      // the command is cleared at the end, because the top level ORs it with the power unit's
      ST_STEP: begin
        if (step_q >= step_limit) begin
          cmd_d   = '0;
          state_d = ST_DONE;
        end else begin
          step_d = step_q + 1'b1;
          if (step.op == INIT_WAIT) begin
            wait_d  = step.wait_cycles;
            state_d = ST_WAIT;
          end else begin
            cmd_d   = step_cmd(step.op, step.mr, step.value);
            taken_d = '0;
            wait_d  = step.wait_cycles;
            state_d = ST_ISSUE;
          end
        end
      end

      ST_DONE: state_d = ST_DONE;

      default: state_d = ST_PHY_WAIT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_PHY_WAIT;
      cmd_q     <= '0;
      taken_q   <= '0;
      step_q    <= '0;
      wait_q    <= '0;
      since_q   <= '0;
      busy_q    <= '0;
      issue_q   <= 1'b0;
      clear_q   <= 1'b0;
      done_q    <= 1'b0;
      pc_done_q <= '0;
    end else begin
      state_q   <= state_d;
      cmd_q     <= cmd_d;
      taken_q   <= taken_d;
      step_q    <= step_d;
      wait_q    <= wait_d;
      since_q   <= since_d;
      busy_q    <= dev_busy_i;
      issue_q   <= state_d == ST_ISSUE;
      clear_q   <= state_d == ST_PAR_CLEAR;
      done_q    <= state_d == ST_DONE;
      pc_done_q <= {NUM_PC{state_d == ST_DONE}};
    end
  end

  `BHM_ASSERT_INIT(StepsFitCount, INIT_STEPS < (1 << STEP_W))

  `BHM_ASSERT(IssueFollowsState, issue_q == (state_q == ST_ISSUE))
  `BHM_ASSERT(ClearFollowsState, clear_q == (state_q == ST_PAR_CLEAR))
  `BHM_ASSERT(DoneFollowsState, done_q == (state_q == ST_DONE))
  `BHM_ASSERT(CopiesFollowDone, pc_done_q == {NUM_PC{done_q}})

  `BHM_ASSERT_KNOWN(ValidKnown, cmd_valid_o)
  `BHM_ASSERT_KNOWN(DoneKnown, init_done_o)
  `BHM_ASSERT(DoneSticky, init_done_o |=> init_done_o)
  `BHM_ASSERT(NoCmdWhenDone, init_done_o |-> (cmd_valid_o == '0))
  `BHM_ASSERT(CmdClearWhenDone, init_done_o |-> (cmd_q == '0))
  `BHM_ASSERT(ClearIsPulse, par_clear_o |=> !par_clear_o)
  `BHM_ASSERT(StepInRange, step_q <= STEP_W'(INIT_STEPS))
  `BHM_ASSERT(CmdParityZero, cmd_q.par == 1'b0)

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    `BHM_ASSERT(ValidHeldUntilTaken,
                (cmd_valid_o[pc] && !cmd_ready_i[pc]) |=> cmd_valid_o[pc] && $stable(cmd_o[pc]))
    `BHM_ASSERT(CmdKnownWhenValid, cmd_valid_o[pc] |-> !$isunknown(cmd_o[pc]))
    `BHM_COVER(ValidWaits, cmd_valid_o[pc] && !cmd_ready_i[pc])
  end

  `BHM_COVER(ChannelsTakeApart, (state_q == ST_ISSUE) && (taken_q != '0))
  `BHM_COVER(Done, init_done_o)

  // no command while a refresh from before the reset may run, or while a wait counts
  `BHM_ASSERT(NoCmdBeforeRefreshEnd,
              (state_q == ST_PAR_CLEAR || state_q == ST_REF_END) |-> (cmd_valid_o == '0))
  `BHM_ASSERT(NoCmdWhileWaitCounts, (state_q == ST_WAIT) |-> (cmd_valid_o == '0))
  `BHM_ASSERT(SinceCounts, $past(rst_ni) && $past(since_q) != '1 |-> since_q == $past(since_q)
                           + 1'b1)
  `BHM_COVER(BusyHoldsFirstCmd, (state_q == ST_REF_END) && rfc_passed && busy_any && (wait_q != '0))
  `BHM_COVER(BusyLimitReached, (state_q == ST_REF_END) && rfc_passed && busy_any && (wait_q == '0))
  `BHM_COVER(StepWaitCounts, (state_q == ST_WAIT) && (step_q != '0))

`ifndef SYNTHESIS
  // Counted apart from the sequence: the cycles since both channels took the last command,
  // the wait that command asks for, and the cycles in which busy was high after tRFC before
  // the first command.
  logic [  WAIT_W:0] idle_q;
  logic [WAIT_W-1:0] step_wait_q;
  logic [WAIT_W-1:0] owed_q;
  logic [  WAIT_W:0] busy_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q      <= '0;
      step_wait_q <= '0;
      owed_q      <= '0;
      busy_run_q  <= '0;
    end else begin
      if (state_q == ST_STEP) step_wait_q <= step.wait_cycles;
      if (state_q == ST_ISSUE && &taken_d) begin
        idle_q <= '0;
        unique case (cmd_q.op)
          ROW_PDX: owed_q <= '0;
          ROW_SRX: owed_q <= exit_wait;
          default: owed_q <= step_wait_q;
        endcase
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
      if (state_q == ST_REF_END && rfc_passed && busy_any && busy_run_q != '1) begin
        busy_run_q <= busy_run_q + 1'b1;
      end
    end
  end

  // the wait of a command step, and the exit wait, are kept before the next command
  `BHM_ASSERT(StepWaitKept, $rose(issue_q) |-> idle_q > (WAIT_W + 1)'(owed_q))
  // the first command comes once tRFC and tRFCpb have passed since the reset and busy is low
  // or has been high for the busy limit after that
  `BHM_ASSERT(FirstCmdAfterRefresh, $rose(issue_q)
                                    && (cmd_q.op == ROW_PDX) |-> since_q >= rfc_wait && (!$past
                                    (busy_any) || busy_run_q >= (WAIT_W + 1)'(busy_limit_i)))
`endif

endmodule
