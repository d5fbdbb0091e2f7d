module tb_regs_status #(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
);
  import bhm_pkg::*;

  localparam int unsigned ROUNDS = 8;
  localparam int unsigned REF_STAT_BASE = 'h0E0;
  localparam int unsigned STATS_BASE = 'h160;
  localparam int unsigned PC_STRIDE = 'h10;

  logic        [APB_ADDR_W-1:0] addr;
  logic                         hit;
  logic        [          31:0] rdata;
  logic                         init_done;
  logic        [           1:0] temp_shift;
  ref_status_t [    NUM_PC-1:0] ref_status;
  pc_stats_t   [    NUM_PC-1:0] pc_stats;
  ret_status_t                  ret_status;
  dlq_status_t [    NUM_PC-1:0] dlq_status;
  pwr_state_e                   pwr_state;

  bhm_regs_status #(
      .NUM_BANKS  (NUM_BANKS),
      .ROW_BITS   (ROW_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .addr_i      (addr),
      .hit_o       (hit),
      .rdata_o     (rdata),
      .init_done_i (init_done),
      .temp_shift_i(temp_shift),
      .ref_status_i(ref_status),
      .pc_stats_i  (pc_stats),
      .ret_status_i(ret_status),
      .dlq_status_i(dlq_status),
      .pwr_state_i (pwr_state)
  );

  int errors = 0;
  int checks = 0;
  int hits = 0;

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int i = 0; i < 256; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  task automatic randomize_inputs();
    init_done  = 1'($urandom());
    temp_shift = 2'($urandom());
    for (int pc = 0; pc < NUM_PC; pc++) begin
      ref_status[pc] = ref_status_t'(random_bits());
      pc_stats[pc]   = pc_stats_t'(random_bits());
      dlq_status[pc] = dlq_status_t'(random_bits());
    end
    ret_status = ret_status_t'(random_bits());
    pwr_state  = pwr_state_e'(2'($urandom()));
  endtask

  // read value of one word address, from the register reference
  function automatic logic [32:0] reference(int unsigned offset);
    logic [31:0] word;
    int unsigned pc;
    word = '0;
    if (offset >= REF_STAT_BASE && offset < REF_STAT_BASE + NUM_PC * PC_STRIDE) begin
      pc = (offset - REF_STAT_BASE) / PC_STRIDE;
      case ((offset - REF_STAT_BASE) % PC_STRIDE)
        'h0: begin
          word[4:0]   = ref_status[pc].owed;
          word[12:8]  = ref_status[pc].pulled_in;
          word[18:16] = ref_status[pc].rate_shift;
        end
        'h4: word = {ref_status[pc].busy_ext_max, ref_status[pc].busy_ext_count};
        'h8: word[15:0] = ref_status[pc].busy_timeout_count;
        default: word = ref_status[pc].ref_count;
      endcase
      return {1'b1, word};
    end
    if (offset >= STATS_BASE && offset < STATS_BASE + NUM_PC * PC_STRIDE) begin
      pc = (offset - STATS_BASE) / PC_STRIDE;
      case ((offset - STATS_BASE) % PC_STRIDE)
        'h0: word = pc_stats[pc].act_count;
        'h4: word = pc_stats[pc].rd_count;
        'h8: word = pc_stats[pc].wr_count;
        default: word = {pc_stats[pc].stray_rd_count, pc_stats[pc].par_err_count};
      endcase
      return {1'b1, word};
    end
    case (offset)
      'h008: begin
        word[5:0]   = 6'(NUM_BANKS);
        word[12:8]  = 5'(ROW_BITS);
        word[22:16] = 7'(QUEUE_DEPTH);
        word[27:24] = 4'd2;
      end
      'h00C: begin
        word[0]   = init_done;
        word[5:4] = temp_shift;
      end
      'h148:   word[15:0] = pc_stats[0].replay_count;
      'h14C:   word[15:0] = pc_stats[1].replay_count;
      'h214: begin
        word[0]   = ret_status.fallback;
        word[1]   = ret_status.changing;
        word[6:4] = ret_status.first_cause;
        word[9:8] = ret_status.mode;
      end
      'h218:   word = {ret_status.seq_gap_count, ret_status.crc_count};
      'h21C:   word = {ret_status.missed_count, ret_status.overflow_count};
      'h220:   word = {ret_status.stray_frame_count, ret_status.busy_timeout_count};
      'h228, 'h22C: begin
        pc = (offset - 'h228) / 4;
        word[6:0] = dlq_status[pc].count;
        word[14:8] = dlq_status[pc].peak;
      end
      'h2CC:   word[1:0] = pwr_state;
      default: return '0;
    endcase
    return {1'b1, word};
  endfunction

  initial begin
    logic [32:0] want;
    for (int round = 0; round < ROUNDS; round++) begin
      randomize_inputs();
      for (int unsigned offset = 0; offset < (1 << APB_ADDR_W); offset += 4) begin
        addr = APB_ADDR_W'(offset);
        #1;
        want = reference(offset);
        checks++;
        if (hit !== want[32] || (want[32] && rdata !== want[31:0])) begin
          errors++;
          if (errors <= 20)
            $error(
                "offset %03h: hit %b data %08h, register map %b %08h",
                offset,
                hit,
                rdata,
                want[32],
                want[31:0]
            );
        end
        if (hit === 1'b1) hits++;
      end
    end

    // the default instance's parameter word as the register reference gives it
    addr = 'h008;
    #1;
    if (NUM_BANKS == 16 && ROW_BITS == 14 && QUEUE_DEPTH == 64 && rdata !== 32'h0240_0E10) begin
      errors++;
      $error("PARAMS %08h, default instance 02400E10", rdata);
    end

    if (hits != ROUNDS * 27) begin
      errors++;
      $error("%0d status registers decoded in %0d rounds, 27 each", hits, ROUNDS);
    end
    if (errors == 0) $display("tb_regs_status passed, %0d checks", checks);
    else $error("tb_regs_status failed, %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
