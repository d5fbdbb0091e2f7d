`include "bhm_assert.svh"

module bhm_regs_ecc
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // decoded access from the register block
    input  logic [APB_ADDR_W-1:0] addr_i,
    input  logic [APB_ADDR_W-1:0] write_addr_i,
    input  logic                  write_i,
    input  logic [          31:0] wdata_i,
    input  logic                  clear_bit_i,
    output logic                  hit_o,
    output logic [          31:0] rdata_o,

    // error log
    output cfg_errlog_t cfg_errlog_o,
    output logic        err_clear_o,
    input  err_status_t err_status_i,

    // patrol scrub
    output cfg_scrub_t        cfg_scrub_o,
    input  logic       [31:0] scrub_count_i,
    input  logic       [31:0] scrub_fixed_i,

    // check-burst caches
    output logic                    cbc_flush_o,
    output logic                    cbc_clear_o,
    input  logic       [NUM_PC-1:0] cbc_busy_i,
    input  cbc_stats_t [NUM_PC-1:0] cbc_stats_i
);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [31:0] word_t;

  localparam addr_t RegErrCount = 12'h240;
  localparam addr_t RegErrBucket = 12'h244;
  localparam addr_t RegErrLeak = 12'h248;
  localparam addr_t RegErrClear = 12'h24C;
  localparam addr_t RegErrCeFirstAddr = 12'h250;
  localparam addr_t RegErrCeFirstSynd = 12'h254;
  localparam addr_t RegErrCeLastAddr = 12'h258;
  localparam addr_t RegErrCeLastSynd = 12'h25C;
  localparam addr_t RegErrUeFirstAddr = 12'h260;
  localparam addr_t RegErrUeFirstSynd = 12'h264;
  localparam addr_t RegErrUeLastAddr = 12'h268;
  localparam addr_t RegErrUeLastSynd = 12'h26C;
  localparam addr_t RegErrBucketRow = 12'h270;
  localparam addr_t RegScrubCtrl = 12'h280;
  localparam addr_t RegScrubInterval = 12'h284;
  localparam addr_t RegScrubCount = 12'h288;
  localparam addr_t RegScrubFixed = 12'h28C;
  localparam addr_t RegCbcCtrl = 12'h290;
  localparam addr_t RegCbcHit = 12'h2A0;
  localparam addr_t RegCbcMiss = 12'h2A4;
  localparam addr_t RegCbcFill = 12'h2A8;
  localparam addr_t RegCbcWb = 12'h2AC;
  localparam addr_t CbcStride = 12'h010;
  localparam int unsigned CbcFlushBit = 0;
  localparam int unsigned CbcClearBit = 1;
  localparam int unsigned CbcBusyBit = 8;

  localparam int unsigned ThresholdW = $bits(cfg_errlog_o.threshold);

  // ADDR register of a record
  function automatic word_t record_addr(err_record_t record);
    word_t value;
    value = '0;
    value[2:0] = record.word;
    value[7:3] = record.slot;
    value[23:8] = record.row;
    value[28:24] = record.bank;
    value[29] = record.pc;
    value[31] = record.valid;
    return value;
  endfunction

  cfg_errlog_t errlog_q;
  cfg_errlog_t errlog_d;
  cfg_scrub_t scrub_q;
  cfg_scrub_t scrub_d;
  logic clear_q;
  logic clear_d;
  logic flush_q;
  logic flush_d;
  logic stats_clear_q;
  logic stats_clear_d;

  // counters of one pseudo channel
  function automatic word_t cbc_count(cbc_stats_t stats, addr_t offset);
    unique case (offset)
      RegCbcHit: return stats.hit_count;
      RegCbcMiss: return stats.miss_count;
      RegCbcFill: return stats.fill_count;
      default: return stats.wb_count;
    endcase
  endfunction

  // read mux
  always_comb begin
    err_record_t bucket_row;

    bucket_row = err_status_i.bucket_row;
    bucket_row.slot = '0;
    bucket_row.word = '0;
    bucket_row.synd = '0;
    rdata_o = '0;
    hit_o = 1'b1;

    unique case (addr_i)
      RegErrCount: rdata_o = {err_status_i.ue_count, err_status_i.ce_count};
      RegErrBucket: rdata_o[ThresholdW-1:0] = errlog_q.threshold;
      RegErrLeak: rdata_o = errlog_q.leak;
      RegErrClear: rdata_o = '0;
      RegErrCeFirstAddr: rdata_o = record_addr(err_status_i.ce_first);
      RegErrCeFirstSynd: rdata_o[CHECK_W-1:0] = err_status_i.ce_first.synd;
      RegErrCeLastAddr: rdata_o = record_addr(err_status_i.ce_last);
      RegErrCeLastSynd: rdata_o[CHECK_W-1:0] = err_status_i.ce_last.synd;
      RegErrUeFirstAddr: rdata_o = record_addr(err_status_i.ue_first);
      RegErrUeFirstSynd: rdata_o[CHECK_W-1:0] = err_status_i.ue_first.synd;
      RegErrUeLastAddr: rdata_o = record_addr(err_status_i.ue_last);
      RegErrUeLastSynd: rdata_o[CHECK_W-1:0] = err_status_i.ue_last.synd;
      RegErrBucketRow: rdata_o = record_addr(bucket_row);
      RegScrubCtrl: rdata_o[0] = scrub_q.enable;
      RegScrubInterval: rdata_o = scrub_q.interval;
      RegScrubCount: rdata_o = scrub_count_i;
      RegScrubFixed: rdata_o = scrub_fixed_i;
      // the pulse in flight counts as busy, so a read right after FLUSH sees it
      RegCbcCtrl: rdata_o[CbcBusyBit] = flush_q || cbc_busy_i != '0;
      RegCbcHit, RegCbcMiss, RegCbcFill, RegCbcWb: rdata_o = cbc_count(cbc_stats_i[0], addr_i);
      RegCbcHit + CbcStride, RegCbcMiss + CbcStride, RegCbcFill + CbcStride, RegCbcWb + CbcStride:
      rdata_o = cbc_count(cbc_stats_i[1], addr_i - CbcStride);
      default: hit_o = 1'b0;
    endcase
  end

  // register writes
  always_comb begin
    errlog_d = errlog_q;
    scrub_d = scrub_q;
    clear_d = 1'b0;
    flush_d = 1'b0;
    stats_clear_d = 1'b0;
    if (write_i) begin
      unique case (write_addr_i)
        RegErrBucket: errlog_d.threshold = wdata_i[ThresholdW-1:0];
        RegErrLeak: errlog_d.leak = wdata_i;
        RegErrClear: clear_d = clear_bit_i;
        RegScrubCtrl: scrub_d.enable = wdata_i[0];
        RegScrubInterval: scrub_d.interval = wdata_i;
        RegCbcCtrl: begin
          flush_d = wdata_i[CbcFlushBit];
          stats_clear_d = wdata_i[CbcClearBit];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errlog_q <= ERRLOG_DEFAULT;
      scrub_q <= SCRUB_DEFAULT;
      clear_q <= 1'b0;
      flush_q <= 1'b0;
      stats_clear_q <= 1'b0;
    end else begin
      errlog_q <= errlog_d;
      scrub_q <= scrub_d;
      clear_q <= clear_d;
      flush_q <= flush_d;
      stats_clear_q <= stats_clear_d;
    end
  end

  assign cfg_errlog_o = errlog_q;
  assign cfg_scrub_o  = scrub_q;
  assign err_clear_o  = clear_q;
  assign cbc_flush_o  = flush_q;
  assign cbc_clear_o  = stats_clear_q;

  `BHM_ASSERT_KNOWN(WriteKnown, write_i)
  `BHM_ASSERT(ErrClearIsPulse, err_clear_o |=> !err_clear_o)
  `BHM_ASSERT(WriteOnlyHere, write_i && !hit_o |=> $stable(errlog_q) && $stable(scrub_q))

  `BHM_ASSERT(CbcFlushIsPulse, cbc_flush_o |=> !cbc_flush_o)
  `BHM_ASSERT(CbcClearIsPulse, cbc_clear_o |=> !cbc_clear_o)
  `BHM_ASSERT_INIT(CbcTwoChannels, NUM_PC == 2)

  `BHM_COVER(ErrClear, err_clear_o)
  `BHM_COVER(CbcFlush, cbc_flush_o)

endmodule
