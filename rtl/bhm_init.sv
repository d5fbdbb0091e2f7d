`include "bhm_assert.svh"

module bhm_init
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        phy_init_done_i,
    input cfg_init_t   cfg_init_i,
    input cfg_timing_t cfg_timing_i,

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

  typedef enum logic [2:0] {
    ST_PHY_WAIT  = 3'd0,
    ST_PAR_CLEAR = 3'd1,
    ST_ISSUE     = 3'd2,
    ST_WAIT      = 3'd3,
    ST_STEP      = 3'd4,
    ST_DONE      = 3'd5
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

  // only the exit times are read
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

      // a reset can find the device in power-down or self-refresh
      ST_PAR_CLEAR: begin
        cmd_d   = make_cmd(ROW_PDX);
        taken_d = '0;
        state_d = ST_ISSUE;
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
            default: state_d = ST_STEP;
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

endmodule
