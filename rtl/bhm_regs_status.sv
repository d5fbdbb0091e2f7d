`include "bhm_assert.svh"

module bhm_regs_status
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
) (
    input  logic [APB_ADDR_W-1:0] addr_i,
    output logic                  hit_o,
    output logic [          31:0] rdata_o,

    input logic                     init_done_i,
    input logic        [       1:0] temp_shift_i,
    input ref_status_t [NUM_PC-1:0] ref_status_i,
    input pc_stats_t   [NUM_PC-1:0] pc_stats_i,
    input ret_status_t              ret_status_i,
    input dlq_status_t [NUM_PC-1:0] dlq_status_i,
    input pwr_state_e               pwr_state_i
);

  typedef logic [APB_ADDR_W-1:0] addr_t;

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned WordShift = 2;

  localparam addr_t RegParams = 12'h008;
  localparam addr_t RegStatus = 12'h00C;
  localparam addr_t RegRefStatBase = 12'h0E0;
  localparam addr_t RegParReplay0 = 12'h148;
  localparam addr_t RegParReplay1 = 12'h14C;
  localparam addr_t RegStatsBase = 12'h160;
  localparam addr_t RegRetStatus = 12'h214;
  localparam addr_t RegRetCount0 = 12'h218;
  localparam addr_t RegRetCount1 = 12'h21C;
  localparam addr_t RegRetCount2 = 12'h220;
  localparam addr_t RegRetDlq0 = 12'h228;
  localparam addr_t RegRetDlq1 = 12'h22C;
  localparam addr_t RegPwrState = 12'h2CC;

  // per pseudo channel blocks of four registers
  localparam int unsigned PcStride = 16;
  localparam int unsigned PcShift = $clog2(PcStride);
  localparam int unsigned PcIdxW = $clog2(NUM_PC);
  localparam addr_t PcBlockBytes = addr_t'(NUM_PC * PcStride);

  function automatic logic in_block(addr_t addr, addr_t base, addr_t bytes);
    return addr_t'(addr - base) < bytes;
  endfunction

  always_comb begin
    logic [PcIdxW-1:0] pc;
    logic [WordShift-1:0] word;

    pc = addr_i[PcShift+:PcIdxW];
    word = addr_i[WordShift+:WordShift];
    rdata_o = '0;
    hit_o = 1'b1;

    unique case (addr_i)
      RegParams: begin
        rdata_o[5:0]   = 6'(NUM_BANKS);
        rdata_o[12:8]  = 5'(ROW_BITS);
        rdata_o[22:16] = 7'(QUEUE_DEPTH);
        rdata_o[27:24] = 4'(NUM_PC);
      end
      RegStatus: begin
        rdata_o[0]   = init_done_i;
        rdata_o[5:4] = temp_shift_i;
      end
      RegParReplay0: rdata_o[COUNT_W-1:0] = pc_stats_i[0].replay_count;
      RegParReplay1: rdata_o[COUNT_W-1:0] = pc_stats_i[1].replay_count;
      RegRetStatus: begin
        rdata_o[0]   = ret_status_i.fallback;
        rdata_o[1]   = ret_status_i.changing;
        rdata_o[6:4] = ret_status_i.first_cause;
        rdata_o[9:8] = ret_status_i.mode;
      end
      RegRetCount0:  rdata_o = {ret_status_i.seq_gap_count, ret_status_i.crc_count};
      RegRetCount1:  rdata_o = {ret_status_i.missed_count, ret_status_i.overflow_count};
      RegRetCount2:  rdata_o = {ret_status_i.stray_frame_count, ret_status_i.busy_timeout_count};
      RegRetDlq0: begin
        rdata_o[DLQ_COUNT_W-1:0] = dlq_status_i[0].count;
        rdata_o[8+:DLQ_COUNT_W]  = dlq_status_i[0].peak;
      end
      RegRetDlq1: begin
        rdata_o[DLQ_COUNT_W-1:0] = dlq_status_i[1].count;
        rdata_o[8+:DLQ_COUNT_W]  = dlq_status_i[1].peak;
      end
      RegPwrState:   rdata_o[1:0] = pwr_state_i;
      default: begin
        if (in_block(addr_i, RegRefStatBase, PcBlockBytes)) begin
          unique case (word)
            0: begin
              rdata_o[4:0]   = ref_status_i[pc].owed;
              rdata_o[12:8]  = ref_status_i[pc].pulled_in;
              rdata_o[18:16] = ref_status_i[pc].rate_shift;
            end
            1: rdata_o = {ref_status_i[pc].busy_ext_max, ref_status_i[pc].busy_ext_count};
            2: rdata_o[15:0] = ref_status_i[pc].busy_timeout_count;
            default: rdata_o = ref_status_i[pc].ref_count;
          endcase
        end else if (in_block(addr_i, RegStatsBase, PcBlockBytes)) begin
          unique case (word)
            0: rdata_o = pc_stats_i[pc].act_count;
            1: rdata_o = pc_stats_i[pc].rd_count;
            2: rdata_o = pc_stats_i[pc].wr_count;
            default: rdata_o = {pc_stats_i[pc].stray_rd_count, pc_stats_i[pc].par_err_count};
          endcase
        end else begin
          hit_o = 1'b0;
        end
      end
    endcase
  end

  // blocks are decoded by slicing the address
  `BHM_ASSERT_INIT(RefStatAligned, RegRefStatBase % PcBlockBytes == 0)
  `BHM_ASSERT_INIT(StatsAligned, RegStatsBase % PcBlockBytes == 0)
  `BHM_ASSERT_INIT(TwoChannels, NUM_PC == 2)

endmodule
