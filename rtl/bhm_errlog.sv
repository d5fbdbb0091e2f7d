`include "bhm_assert.svh"

module bhm_errlog
  import bhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_errlog_t cfg_i,
    input logic        clear_i,

    input logic       [NUM_PC-1:0] event_valid_i,
    input ecc_event_t [NUM_PC-1:0] event_i,

    output err_status_t status_o,
    output logic        ce_event_o,
    output logic        ue_event_o,
    output logic        bucket_event_o
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BUCKETS = 16;
  localparam int unsigned BUCKET_W = 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned LEAK_W = 32;
  localparam logic [BUCKET_W-1:0] BucketMax = '1;
  localparam logic [COUNT_W-1:0] CountMax = '1;

  typedef struct packed {
    logic       pc;
    ecc_event_t info;
  } log_event_t;

  // row of a bucket
  typedef struct packed {
    logic                  pc;
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
  } row_key_t;

  // arrival queue, both channels may push in one cycle, PC0 first
  log_event_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] head_q;
  logic [QUEUE_PTR_W-1:0] head_d;
  logic [QUEUE_COUNT_W-1:0] fill_q;
  logic [QUEUE_COUNT_W-1:0] fill_d;
  logic [NUM_PC-1:0][QUEUE_PTR_W-1:0] push_ptr;
  logic [NUM_PC-1:0] push;
  logic pop;

  always_comb begin
    logic [QUEUE_PTR_W-1:0] ptr;
    ptr = head_q + QUEUE_PTR_W'(fill_q);
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      push[pc] = event_valid_i[pc] && !clear_i;
      push_ptr[pc] = ptr;
      ptr = ptr + QUEUE_PTR_W'(push[pc]);
    end
  end

  assign pop = (fill_q != '0) && !clear_i;

  always_comb begin
    head_d = head_q;
    fill_d = fill_q;
    if (clear_i) begin
      head_d = '0;
      fill_d = '0;
    end else begin
      head_d = head_q + QUEUE_PTR_W'(pop);
      fill_d = fill_q + QUEUE_COUNT_W'(push[0]) + QUEUE_COUNT_W'(push[1]) - QUEUE_COUNT_W'(pop);
    end
  end

  // storage needs no reset, it is only read behind the fill count
  always_ff @(posedge clk_i) begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      if (push[pc]) queue_q[push_ptr[pc]] <= '{pc: 1'(pc), info: event_i[pc]};
    end
  end

  // event register, the log and the table act on it in the next cycle
  logic ev_valid_q;
  log_event_t ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      fill_q <= '0;
      ev_valid_q <= 1'b0;
      ev_q <= '0;
    end else begin
      head_q <= head_d;
      fill_q <= fill_d;
      ev_valid_q <= pop;
      if (pop) ev_q <= queue_q[head_q];
    end
  end

  logic log_ce;
  logic log_ue;
  row_key_t ev_key;
  err_record_t ce_record;
  err_record_t ue_record;

  assign log_ce = ev_valid_q && ev_q.info.ce;
  assign log_ue = ev_valid_q && ev_q.info.ue;
  assign ev_key = '{pc: ev_q.pc, bank: ev_q.info.bank, row: ev_q.info.row};

  always_comb begin
    ce_record = '{
        valid: 1'b1,
        pc: ev_q.pc,
        bank: ev_q.info.bank,
        row: ev_q.info.row,
        slot: ev_q.info.slot,
        word: ev_q.info.ce_word,
        synd: ev_q.info.ce_synd
    };
    ue_record = ce_record;
    ue_record.word = ev_q.info.ue_word;
    ue_record.synd = ev_q.info.ue_synd;
  end

  // leak timer, its pulse is registered so the table sees a flop
  logic [LEAK_W-1:0] leak_timer_q;
  logic [LEAK_W-1:0] leak_timer_next;
  logic leak_due;
  logic leak_q;

  assign leak_timer_next = leak_timer_q + 1'b1;
  assign leak_due = (cfg_i.leak != '0) && (leak_timer_next >= cfg_i.leak);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_timer_q <= '0;
      leak_q <= 1'b0;
    end else begin
      leak_timer_q <= (leak_due || (cfg_i.leak == '0)) ? '0 : leak_timer_next;
      leak_q <= leak_due;
    end
  end

  // bucket table, an entry holds a row while its count is above zero
  row_key_t [BUCKETS-1:0] key_q;
  logic [BUCKETS-1:0][BUCKET_W-1:0] bucket_q;
  logic [BUCKETS-1:0][BUCKET_W-1:0] bucket_d;
  logic [BUCKETS-1:0] used;
  logic [BUCKETS-1:0] hit;
  logic [BUCKETS-1:0] lowest;
  logic [BUCKETS-1:0] chosen;
  logic [BUCKETS-1:0] reach;

  always_comb begin
    for (int unsigned i = 0; i < BUCKETS; i++) begin
      used[i] = (bucket_q[i] != '0);
      hit[i]  = used[i] && (key_q[i] == ev_key);
    end
  end

  // Every pair of counts is compared at once rather than in a tree: an entry is the lowest when
  // it is below every entry before it and not above any entry after it.
  always_comb begin
    for (int unsigned i = 0; i < BUCKETS; i++) begin
      lowest[i] = 1'b1;
      for (int unsigned j = 0; j < BUCKETS; j++) begin
        if (j < i && bucket_q[i] >= bucket_q[j]) lowest[i] = 1'b0;
        if (j > i && bucket_q[i] > bucket_q[j]) lowest[i] = 1'b0;
      end
    end
  end

  // A count chosen in a leak cycle keeps its value, the leak and the event cancel. Only a net
  // rise can reach the threshold, and a threshold of 0 is never reached by one.
  always_comb begin
    chosen = '0;
    if (log_ce) chosen = (hit != '0) ? hit : lowest;
    for (int unsigned i = 0; i < BUCKETS; i++) begin
      bucket_d[i] = bucket_q[i];
      reach[i] = 1'b0;
      if (chosen[i] && hit == '0) begin
        // a new row starts from zero, whatever the replaced row had counted
        bucket_d[i] = BUCKET_W'(1);
        reach[i] = (bucket_d[i] == cfg_i.threshold);
      end else if (chosen[i]) begin
        if (!(leak_q && bucket_q[i] != '0) && bucket_q[i] != BucketMax) begin
          bucket_d[i] = bucket_q[i] + 1'b1;
          reach[i] = (bucket_d[i] == cfg_i.threshold);
        end
      end else if (leak_q && bucket_q[i] != '0) begin
        bucket_d[i] = bucket_q[i] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      bucket_q <= '0;
    end else begin
      for (int unsigned i = 0; i < BUCKETS; i++) begin
        if (clear_i) begin
          bucket_q[i] <= '0;
        end else begin
          bucket_q[i] <= bucket_d[i];
          if (chosen[i]) key_q[i] <= ev_key;
        end
      end
    end
  end

  // counts, records and event pulses
  err_status_t status_q;
  logic ce_event_q;
  logic ue_event_q;
  logic bucket_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      ce_event_q <= 1'b0;
      ue_event_q <= 1'b0;
      bucket_event_q <= 1'b0;
    end else if (clear_i) begin
      status_q <= '0;
      ce_event_q <= 1'b0;
      ue_event_q <= 1'b0;
      bucket_event_q <= 1'b0;
    end else begin
      ce_event_q <= log_ce;
      ue_event_q <= log_ue;
      bucket_event_q <= (reach != '0);
      if (log_ce) begin
        if (status_q.ce_count != CountMax) status_q.ce_count <= status_q.ce_count + 1'b1;
        if (!status_q.ce_first.valid) status_q.ce_first <= ce_record;
        status_q.ce_last <= ce_record;
      end
      if (log_ue) begin
        if (status_q.ue_count != CountMax) status_q.ue_count <= status_q.ue_count + 1'b1;
        if (!status_q.ue_first.valid) status_q.ue_first <= ue_record;
        status_q.ue_last <= ue_record;
      end
      if (reach != '0) begin
        status_q.bucket_row <= '{
            valid: 1'b1,
            pc: ev_q.pc,
            bank: ev_q.info.bank,
            row: ev_q.info.row,
            slot: '0,
            word: '0,
            synd: '0
        };
      end
    end
  end

  assign status_o = status_q;
  assign ce_event_o = ce_event_q;
  assign ue_event_o = ue_event_q;
  assign bucket_event_o = bucket_event_q;

  `BHM_ASSERT_INIT(TwoChannels, NUM_PC == 2)

  // queue and table invariants
  `BHM_ASSERT_KNOWN(EventValidKnown, event_valid_i)
  `BHM_ASSERT(
      QueueNoOverflow,
      fill_q + QUEUE_COUNT_W'(push[0]) + QUEUE_COUNT_W'(push[1]) <= QUEUE_COUNT_W'(QUEUE_DEPTH) + QUEUE_COUNT_W'(pop))
  `BHM_ASSERT(EventSpacing0, event_valid_i[0] |=> !event_valid_i[0])
  `BHM_ASSERT(EventSpacing1, event_valid_i[1] |=> !event_valid_i[1])
  `BHM_ASSERT(OneLowest, $onehot(lowest))
  `BHM_ASSERT(HitUnique, $onehot0(hit))
  `BHM_ASSERT(ReachOnce, $onehot0(reach))

  `BHM_COVER(BothChannels, event_valid_i == '1)
  `BHM_COVER(Replacement, log_ce && hit == '0 && (chosen & used) != '0)
  `BHM_COVER(LeakWithEvent, leak_q && log_ce)
  `BHM_COVER(BucketReached, bucket_event_o)

endmodule
