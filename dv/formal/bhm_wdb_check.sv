`include "bhm_assert.svh"

module bhm_wdb_check
  import bhm_pkg::*;
#(
    parameter int unsigned DEPTH = WDB_DEPTH,

    // follow every slot rather than the one named by key_i
    parameter bit EVERY_SLOT = 1'b1,

    localparam int unsigned FREE_PORTS = 2 * NUM_PC,
    localparam int unsigned FOLLOW     = EVERY_SLOT ? DEPTH : 1
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          line_drop_i,
    input logic                                          w_valid_i,
    input logic                                          w_ready_o,
    input logic                                          done_valid_o,
    input line_req_t                                     done_req_o,
    input logic                                          done_drop_o,
    input logic                                          done_empty_o,
    input logic                                          scrub_alloc_gnt_o,
    input logic      [WDB_IDX_W-1:0]                     scrub_alloc_idx_o,
    input logic      [   NUM_PC-1:0][1:0]                free_valid_i,
    input logic      [   NUM_PC-1:0][1:0][WDB_IDX_W-1:0] free_idx_i,
    input logic      [    DEPTH-1:0]                     free_q,
    input logic      [WDB_IDX_W-1:0]                     key_i
);

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_FILL   = 2'd1,
    SLOT_QUEUED = 2'd2,
    SLOT_SCRUB  = 2'd3
  } slot_e;

  logic [FREE_PORTS-1:0] free_valid_flat;
  logic [FREE_PORTS-1:0][WDB_IDX_W-1:0] free_idx_flat;

  assign free_valid_flat = free_valid_i;
  assign free_idx_flat   = free_idx_i;

  // a line whose first beat has been taken; the slot map gives the slot of its first beat
  logic mid_line_q;
  logic w_fire;
  logic w_alloc;

  assign w_fire  = w_valid_i && w_ready_o;
  assign w_alloc = w_fire && !mid_line_q && !line_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mid_line_q <= 1'b0;
    else if (w_fire) mid_line_q <= !done_valid_o;
  end

  for (genvar k = 0; k < FOLLOW; k++) begin : g_slot
    logic  [WDB_IDX_W-1:0] key;
    logic                  taken;
    logic                  scrubbed;
    logic                  released;
    logic                  own_done;
    slot_e                 state_q;

    assign key = EVERY_SLOT ? WDB_IDX_W'(k) : key_i;
    assign taken = w_alloc && scrub_alloc_idx_o == key;
    assign scrubbed = scrub_alloc_gnt_o && scrub_alloc_idx_o == key;
    assign own_done = done_valid_o && !done_drop_o && (state_q == SLOT_FILL || taken);

    always_comb begin
      released = 1'b0;
      for (int f = 0; f < FREE_PORTS; f++) begin
        released = released || (free_valid_flat[f] && free_idx_flat[f] == key);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= SLOT_FREE;
      end else begin
        if (taken) state_q <= SLOT_FILL;
        if (scrubbed) state_q <= SLOT_SCRUB;
        if (own_done) state_q <= done_empty_o ? SLOT_FREE : SLOT_QUEUED;
        if (released) state_q <= SLOT_FREE;
      end
    end

    // a slot is taken only while free, its line names it, and it is released once, after
    // its write was queued or as an unused scrub slot
    `BHM_ASSERT(WdbTakeFree, !(taken || scrubbed) || state_q == SLOT_FREE)
    `BHM_ASSERT(WdbDoneSlot, !own_done || done_req_o.wdb_idx == key)
    `BHM_ASSERT(WdbReleaseUsed, !released || state_q inside {SLOT_QUEUED, SLOT_SCRUB})
    `BHM_ASSERT(WdbMapFree, free_q[key] == (state_q == SLOT_FREE))
  end

endmodule
