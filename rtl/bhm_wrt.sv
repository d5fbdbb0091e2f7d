`include "bhm_assert.svh"

module bhm_wrt
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the wheel runs while the table mode is in effect
    input logic                  run_i,
    input logic [RET_TIME_W-1:0] slot_period_i,
    input logic [   WRT_IDX_W:0] table_len_i,
    input logic [           1:0] temp_shift_i,

    // register window, only while the wheel is stopped
    input  logic                       win_en_i,
    input  logic                       win_we_i,
    input  logic       [WRT_IDX_W-1:0] win_idx_i,
    input  wrt_entry_t                 win_wdata_i,
    output wrt_entry_t                 win_rdata_o,

    // pushes into the deadline queues
    output logic      [NUM_PC-1:0] push_valid_o,
    output weak_row_t              push_row_o,
    input  logic      [NUM_PC-1:0] push_ready_i,

    output logic overflow_o,
    output logic revolution_o,
    output logic wake_o
);

  localparam logic [WHEEL_SLOT_W-1:0] LastSlot = WHEEL_SLOT_W'(WHEEL_SLOTS - 1);

  // wheel state
  logic                          running_q;
  logic       [WHEEL_SLOT_W-1:0] slot_d;
  logic       [WHEEL_SLOT_W-1:0] slot_q;
  logic       [  RET_TIME_W-1:0] timer_d;
  logic       [  RET_TIME_W-1:0] timer_q;
  logic                          started_q;
  logic                          wrapped_q;
  logic                          wrap_late_q;
  logic                          overflow_q;
  logic                          revolution_q;

  // scan state
  logic       [     WRT_IDX_W:0] ptr_d;
  logic       [     WRT_IDX_W:0] ptr_q;
  logic                          done_d;
  logic                          done_q;
  logic                          read_q;
  wrt_entry_t                    head_q;

  logic                          start;
  logic                          active;
  logic                          tick;
  logic                          wrap;
  logic       [  RET_TIME_W-1:0] period;
  logic       [  RET_TIME_W-1:0] period_load;
  wrt_entry_t                    head;
  logic                          next_done;
  logic                          due;
  logic                          push;
  logic                          late_head;
  logic                          scan_read;
  logic       [   WRT_IDX_W-1:0] scan_addr;

  // table port
  logic                          ram_en;
  logic                          ram_we;
  logic       [   WRT_IDX_W-1:0] ram_addr;
  wrt_entry_t                    ram_rdata;

  assign start = run_i && !running_q;
  assign active = run_i && running_q;
  assign period = slot_period_i >> temp_shift_i;
  assign period_load = (period == '0) ? '0 : period - 1'b1;
  assign tick = active && (timer_q == '0);
  assign wrap = tick && (slot_q == LastSlot);

  // the entry at the scan pointer: straight from the RAM after a read, held after that
  assign head = read_q ? ram_rdata : head_q;
  assign next_done = (ptr_q + 1'b1) >= table_len_i;
  assign due = active && !done_q && (head.slot <= slot_q);
  assign push = due && push_ready_i[head.pc];
  assign late_head = !done_q && (head.slot < slot_q);

  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      push_valid_o[pc] = push && (head.pc == 1'(pc));
    end
  end

  assign push_row_o = '{bank: head.bank, row: head.row};
  assign wake_o = due;

  // scan pointer, and the read of the next entry
  //
  // the end of the table is registered with the pointer to keep the length compare off the
  // push, so a new table length applies from the cycle after it arrives
  always_comb begin
    ptr_d     = ptr_q;
    done_d    = ptr_q >= table_len_i;
    scan_read = 1'b0;
    scan_addr = ptr_q[WRT_IDX_W-1:0] + 1'b1;
    if (start || wrap) begin
      ptr_d     = '0;
      done_d    = table_len_i == '0;
      scan_read = 1'b1;
      scan_addr = '0;
    end else if (push) begin
      ptr_d     = ptr_q + 1'b1;
      done_d    = next_done;
      scan_read = 1'b1;
    end
  end

  // slot timer
  always_comb begin
    slot_d  = slot_q;
    timer_d = timer_q;
    if (start) begin
      slot_d  = '0;
      timer_d = period_load;
    end else if (tick) begin
      slot_d  = slot_q + 1'b1;
      timer_d = period_load;
    end else if (active) begin
      timer_d = timer_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      slot_q       <= '0;
      timer_q      <= '0;
      ptr_q        <= '0;
      done_q       <= 1'b1;
      read_q       <= 1'b0;
      started_q    <= 1'b0;
      wrapped_q    <= 1'b0;
      wrap_late_q  <= 1'b0;
      overflow_q   <= 1'b0;
      revolution_q <= 1'b0;
    end else begin
      running_q    <= run_i;
      slot_q       <= slot_d;
      timer_q      <= timer_d;
      ptr_q        <= ptr_d;
      done_q       <= done_d;
      read_q       <= run_i && scan_read;
      started_q    <= tick;
      wrapped_q    <= wrap;
      wrap_late_q  <= wrap && (push ? !next_done : !done_q);
      overflow_q   <= active && started_q && (wrapped_q ? wrap_late_q : late_head);
      revolution_q <= wrap;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head;
  end

  assign overflow_o = overflow_q;
  assign revolution_o = revolution_q;

  // the wheel owns the port while it runs
  assign ram_en = run_i ? scan_read : win_en_i;
  assign ram_we = !run_i && win_en_i && win_we_i;
  assign ram_addr = run_i ? scan_addr : win_idx_i;

  bhm_ram_sp #(
      .DEPTH(WRT_DEPTH),
      .WIDTH($bits(wrt_entry_t))
  ) u_ram (
      .clk_i    (clk_i),
      .en_i     (ram_en),
      .we_i     (ram_we),
      .addr_i   (ram_addr),
      .wr_data_i(win_wdata_i),
      .rd_data_o(ram_rdata)
  );

  assign win_rdata_o = ram_rdata;

  `BHM_ASSERT(WindowOnlyWhileStopped, win_en_i |-> !run_i)
  `BHM_ASSERT(TableLenInRange, table_len_i <= (WRT_IDX_W + 1)'(WRT_DEPTH))
  `BHM_ASSERT(PointerInRange, ptr_q <= (WRT_IDX_W + 1)'(WRT_DEPTH))
  `BHM_ASSERT(DoneFollowsPointer, active |-> done_q == (ptr_q >= $past(table_len_i)))
  `BHM_ASSERT(OnePushPerCycle, $onehot0(push_valid_o))
  `BHM_ASSERT(PushOnlyWhenReady, (push_valid_o & ~push_ready_i) == '0)
  `BHM_ASSERT(HeadKnown, active && !done_q |-> !$isunknown(head))
  `BHM_ASSERT(PushRowKnown, push |-> !$isunknown(push_row_o))

  `BHM_COVER(ScanStalled, due && !push)
  `BHM_COVER(SlotOverflow, overflow_o)
  `BHM_COVER(Revolution, revolution_o)

endmodule
