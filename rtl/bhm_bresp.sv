`include "bhm_assert.svh"

module bhm_bresp
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // one entry per accepted AW burst
    input  logic                alloc_valid_i,
    input  logic [AXI_ID_W-1:0] alloc_id_i,
    output logic                alloc_room_o,

    // write lines leave in AW order, queued or dropped
    input logic retire_valid_i,
    input logic retire_last_i,
    input logic retire_drop_i,

    // AXI write response
    output logic [AXI_ID_W-1:0] b_id_o,
    output logic [         1:0] b_resp_o,
    output logic                b_valid_o,
    input  logic                b_ready_i
);

  `BHM_ASSERT_INIT(DepthPowerOfTwo, DEPTH == 2 ** PTR_W)

  logic [DEPTH-1:0][AXI_ID_W-1:0] id_q;
  axi_resp_e [DEPTH-1:0] resp_q;

  logic [PTR_W-1:0] alloc_ptr_q;
  logic [PTR_W-1:0] done_ptr_q;
  logic [PTR_W-1:0] resp_ptr_q;
  logic [COUNT_W-1:0] open_count_q;
  logic [COUNT_W-1:0] open_count_d;
  logic [COUNT_W-1:0] done_count_q;
  logic [COUNT_W-1:0] done_count_d;
  logic error_q;
  logic error_d;
  logic burst_done;
  logic b_fire;

  assign alloc_room_o = (open_count_q != COUNT_W'(DEPTH));
  assign burst_done   = retire_valid_i && retire_last_i;
  assign b_fire       = b_valid_o && b_ready_i;

  // counts of open bursts and of ready responses
  always_comb begin
    open_count_d = open_count_q + COUNT_W'(alloc_valid_i) - COUNT_W'(b_fire);
    done_count_d = done_count_q + COUNT_W'(burst_done) - COUNT_W'(b_fire);
    error_d      = error_q;
    if (retire_valid_i) error_d = retire_last_i ? 1'b0 : (error_q || retire_drop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      done_ptr_q   <= '0;
      resp_ptr_q   <= '0;
      open_count_q <= '0;
      done_count_q <= '0;
      error_q      <= 1'b0;
    end else begin
      if (alloc_valid_i) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (burst_done) done_ptr_q <= done_ptr_q + 1'b1;
      if (b_fire) resp_ptr_q <= resp_ptr_q + 1'b1;
      open_count_q <= open_count_d;
      done_count_q <= done_count_d;
      error_q      <= error_d;
    end
  end

  // table storage
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) id_q[alloc_ptr_q] <= alloc_id_i;
    if (burst_done) begin
      resp_q[done_ptr_q] <= (error_q || retire_drop_i) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    end
  end

  assign b_valid_o = (done_count_q != '0);
  assign b_id_o    = id_q[resp_ptr_q];
  assign b_resp_o  = resp_q[resp_ptr_q];

  `BHM_ASSERT(AllocHasRoom, alloc_valid_i |-> alloc_room_o)
  `BHM_ASSERT(RetireOpenBurst, burst_done |-> done_count_q < open_count_q)
  `BHM_ASSERT(DoneWithinOpen, done_count_q <= open_count_q)
  `BHM_ASSERT(BValidHeld, b_valid_o && !b_ready_i |=> b_valid_o)
  `BHM_ASSERT(BPayloadStable, b_valid_o && !b_ready_i |=> $stable({b_id_o, b_resp_o}))
  `BHM_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `BHM_ASSERT_KNOWN(BPayloadKnown, b_valid_o ? {b_id_o, b_resp_o} : '0)

endmodule
