`include "bhm_assert.svh"

module bhm_bresp_check
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned PORTS     = 3,
    parameter  int unsigned PENDING_W = 4,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           alloc_valid_i,
    input logic [AXI_ID_W-1:0]            alloc_id_i,
    input logic                           alloc_room_o,
    input logic                           split_valid_i,
    input logic                           split_last_i,
    input logic                           split_drop_i,
    input logic [   PTR_W-1:0]            split_tag_o,
    input logic [   PORTS-1:0]            retire_valid_i,
    input logic [   PORTS-1:0][PTR_W-1:0] retire_tag_i,
    input logic [AXI_ID_W-1:0]            b_id_o,
    input logic [         1:0]            b_resp_o,
    input logic                           b_valid_o,
    input logic                           b_ready_i
);

  logic b_fire;
  logic split_first;

  // Bursts not yet split wait in AW order with their ID and the number of
  // open bursts of that ID opened before them. A burst takes the tag of its
  // first line, and from then on the checker keeps its ID, that count, the
  // lines split and not yet retired, whether the last line has been split
  // and whether a line was dropped, under its tag.
  logic [DEPTH-1:0][AXI_ID_W-1:0] wait_id_q;
  logic [DEPTH-1:0][COUNT_W-1:0] wait_ahead_q;
  logic [PTR_W-1:0] wait_head_q;
  logic [COUNT_W-1:0] wait_count_q;
  logic [DEPTH-1:0] wait_valid;
  logic [PTR_W-1:0] wait_tail;

  logic [DEPTH-1:0] open_q;
  logic [DEPTH-1:0][AXI_ID_W-1:0] id_q;
  logic [DEPTH-1:0][COUNT_W-1:0] ahead_q;
  logic [DEPTH-1:0][PENDING_W-1:0] lines_q;
  logic [DEPTH-1:0] last_q;
  logic [DEPTH-1:0] dropped_q;
  logic [DEPTH-1:0][PENDING_W-1:0] retiring;
  logic in_burst_q;
  logic [PTR_W-1:0] burst_tag_q;

  // open bursts of the new burst's ID
  logic [COUNT_W-1:0] alloc_ahead;

  // the burst that B answers, first open burst of its ID
  logic [DEPTH-1:0] answers;
  logic [PTR_W-1:0] answer_tag;
  logic [DEPTH-1:0] complete;
  logic [DEPTH-1:0] first_of_id;
  logic answerable;
  logic other_answerable;
  logic [COUNT_W-1:0] open_count;

  // a response due in this cycle
  logic due_q;

  // response held from the last cycle
  logic held_q;
  logic [AXI_ID_W-1:0] held_id_q;
  logic [1:0] held_resp_q;

  assign b_fire      = b_valid_o && b_ready_i;
  assign split_first = split_valid_i && !in_burst_q;
  assign wait_tail   = PTR_W'(32'(wait_head_q) + 32'(wait_count_q));

  always_comb begin
    alloc_ahead = '0;
    answer_tag  = '0;
    open_count  = wait_count_q;
    for (int unsigned t = 0; t < DEPTH; t++) begin
      wait_valid[t] = COUNT_W'((t + DEPTH - 32'(wait_head_q)) % DEPTH) < wait_count_q;
      alloc_ahead += COUNT_W'(open_q[t] && id_q[t] == alloc_id_i);
      alloc_ahead += COUNT_W'(wait_valid[t] && wait_id_q[t] == alloc_id_i);
      complete[t] = last_q[t] && lines_q[t] == '0;
      first_of_id[t] = open_q[t] && ahead_q[t] == '0;
      answers[t] = first_of_id[t] && id_q[t] == b_id_o;
      if (answers[t]) answer_tag = PTR_W'(t);
      open_count += COUNT_W'(open_q[t]);
      retiring[t] = '0;
      for (int unsigned k = 0; k < PORTS; k++) begin
        retiring[t] += PENDING_W'(retire_valid_i[k] && retire_tag_i[k] == PTR_W'(t));
      end
    end
    answerable = (first_of_id & complete) != '0;
    other_answerable = (first_of_id & complete & ~answers) != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_head_q  <= '0;
      wait_count_q <= '0;
      open_q       <= '0;
      id_q         <= '0;
      ahead_q      <= '0;
      lines_q      <= '0;
      last_q       <= '0;
      dropped_q    <= '0;
      in_burst_q   <= 1'b0;
      burst_tag_q  <= '0;
    end else begin
      wait_count_q <= wait_count_q + COUNT_W'(alloc_valid_i) - COUNT_W'(split_first);
      if (split_first) wait_head_q <= wait_head_q + 1'b1;
      if (split_valid_i) begin
        in_burst_q  <= !split_last_i;
        burst_tag_q <= split_tag_o;
      end

      // a response counts down the later bursts of its ID, waiting or open
      for (int unsigned t = 0; t < DEPTH; t++) begin
        if (b_fire && open_q[t] && id_q[t] == b_id_o) begin
          if (answers[t]) open_q[t] <= 1'b0;
          else ahead_q[t] <= ahead_q[t] - 1'b1;
        end
        lines_q[t] <= lines_q[t] + PENDING_W'(split_valid_i && split_tag_o == PTR_W'(t))
            - retiring[t];
        if (split_valid_i && split_tag_o == PTR_W'(t)) begin
          last_q[t]    <= last_q[t] || split_last_i;
          dropped_q[t] <= dropped_q[t] || split_drop_i;
        end
      end

      // the first line gives the oldest waiting burst its tag
      if (split_first) begin
        open_q[split_tag_o] <= 1'b1;
        id_q[split_tag_o] <= wait_id_q[wait_head_q];
        ahead_q[split_tag_o]   <= wait_ahead_q[wait_head_q] -
            COUNT_W'(b_fire && wait_id_q[wait_head_q] == b_id_o);
        lines_q[split_tag_o] <= PENDING_W'(1) - retiring[split_tag_o];
        last_q[split_tag_o] <= split_last_i;
        dropped_q[split_tag_o] <= split_drop_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < DEPTH; t++) begin
      if (b_fire && wait_valid[t] && wait_id_q[t] == b_id_o) begin
        wait_ahead_q[t] <= wait_ahead_q[t] - 1'b1;
      end
    end
    if (alloc_valid_i) begin
      wait_id_q[wait_tail]    <= alloc_id_i;
      wait_ahead_q[wait_tail] <= alloc_ahead - COUNT_W'(b_fire && alloc_id_i == b_id_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q       <= 1'b0;
      held_q      <= 1'b0;
      held_id_q   <= '0;
      held_resp_q <= '0;
    end else begin
      due_q       <= (!b_valid_o && answerable) || (b_fire && other_answerable);
      held_q      <= b_valid_o && !b_ready_i;
      held_id_q   <= b_id_o;
      held_resp_q <= b_resp_o;
    end
  end

  // room for DEPTH open bursts, and a free tag for each new burst that its lines keep
  `BHM_ASSERT(BrespRoom, alloc_room_o == (open_count != COUNT_W'(DEPTH)))
  `BHM_ASSERT(BrespSplitOpen, !split_valid_i || wait_count_q != '0 || in_burst_q)
  `BHM_ASSERT(BrespTagFree, !split_first || !open_q[split_tag_o])
  `BHM_ASSERT(BrespTagKept, !(split_valid_i && in_burst_q) || split_tag_o == burst_tag_q)

  // A response answers the first open burst of its ID, once its last line
  // has been split and every line of it has retired, in whatever order, with
  // DECERR exactly when one of its lines was dropped.
  `BHM_ASSERT(BrespFirstOfId, !b_valid_o || answers != '0)
  `BHM_ASSERT(BrespWhenRetired, !b_valid_o || complete[answer_tag])
  `BHM_ASSERT(BrespCode,
              !b_valid_o || b_resp_o == (dropped_q[answer_tag] ? AXI_RESP_DECERR : AXI_RESP_OKAY))

  // a burst that may answer is shown in the next cycle, also after another response is taken
  `BHM_ASSERT(BrespShown, !due_q || b_valid_o)

  // a response waits unchanged for ready
  `BHM_ASSERT(BrespHeld, !held_q || (b_valid_o && b_id_o == held_id_q && b_resp_o == held_resp_q))

endmodule
