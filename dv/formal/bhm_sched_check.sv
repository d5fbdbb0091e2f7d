`include "bhm_assert.svh"

module bhm_sched_check #(
    parameter int unsigned NUM_ENTRIES = 72
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   run_i,
    input logic                   dir_write_i,
    input logic                   dir_write_next_i,
    input logic                   rd_head_starving_i,
    input logic                   wr_head_starving_i,
    input logic                   cont_valid_next_i,
    input logic                   col_enable_i,
    input logic [NUM_ENTRIES-1:0] col_req_i,
    input logic                   col_issue_i
);

  // direction of the previous cycle
  logic dir_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dir_write_q <= 1'b0;
    else dir_write_q <= dir_write_i;
  end

  logic turned;
  logic head_starving;
  logic head_write;

  assign turned        = dir_write_i != dir_write_q;
  assign head_starving = rd_head_starving_i || wr_head_starving_i;
  assign head_write    = wr_head_starving_i;

  // a new direction is kept for a second cycle
  `BHM_ASSERT(SchedDirectionKept, !(turned && dir_write_next_i != dir_write_i))

  // a starving head keeps its direction, and takes it in the first cycle that allows a turn
  `BHM_ASSERT(SchedHeadStarvingOne, !(rd_head_starving_i && wr_head_starving_i))
  `BHM_ASSERT(SchedHeadKeeps,
              !(head_starving && dir_write_i == head_write && dir_write_next_i != dir_write_i))
  `BHM_ASSERT(
      SchedHeadTakes,
      !(head_starving && dir_write_i != head_write && !turned && run_i && !cont_valid_next_i && dir_write_next_i == dir_write_i))

  // a column request that is ready in the current direction issues in its cycle
  `BHM_ASSERT(SchedReadyIssues, !(col_enable_i && col_req_i != '0 && !col_issue_i))

endmodule
