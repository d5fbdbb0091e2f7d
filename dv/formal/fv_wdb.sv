`include "bhm_assert.svh"

module fv_wdb
  import bhm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           line_valid_i,
    input line_req_t                                      line_req_i,
    input logic                                           line_pc_i,
    input logic                                           line_drop_i,
    input logic      [           8:0]                     line_beats_i,
    input logic                                           line_last_i,
    input logic      [AXI_STRB_W-1:0]                     w_strb_i,
    input logic                                           w_last_i,
    input logic                                           w_valid_i,
    input logic                                           done_ready_i,
    input logic                                           scrub_alloc_req_i,
    input logic      [    NUM_PC-1:0][1:0]                free_valid_i,
    input logic      [    NUM_PC-1:0][1:0][WDB_IDX_W-1:0] free_idx_i,
    input logic      [ WDB_IDX_W-1:0]                     key_i
);

  logic                                           line_pop_o;
  logic                                           w_ready_o;
  logic                                           done_valid_o;
  line_req_t                                      done_req_o;
  logic                                           done_pc_o;
  logic                                           done_drop_o;
  logic                                           done_empty_o;
  logic                                           done_last_o;
  logic      [   NUM_PC-1:0]                      merge_ready_o;
  logic                                           scrub_alloc_gnt_o;
  logic      [WDB_IDX_W-1:0]                      scrub_alloc_idx_o;
  logic      [   NUM_PC-1:0][        BURST_W-1:0] rd_data_o;
  logic      [   NUM_PC-1:0][    BURST_BYTES-1:0] rd_ben_o;
  logic      [   NUM_PC-1:0][WORDS_PER_BURST-1:0] rd_poison_o;

  logic                                           started_q = 1'b0;
  logic      [WDB_IDX_W-1:0]                      key_q;
  logic                                           line_valid_q;
  logic                                           line_pop_q;
  logic                                           line_drop_q;
  logic      [          8:0]                      line_beats_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    key_q        <= key_i;
    line_valid_q <= line_valid_i;
    line_pop_q   <= line_pop_o;
    line_drop_q  <= line_drop_i;
    line_beats_q <= line_beats_i;
  end

  // the slot of the line being filled, from the unit's own state
  logic [WDB_IDX_W-1:0] open_slot;
  logic                 open_line;

  assign open_slot = u_wdb.line_slot;
  assign open_line = !u_wdb.first_beat || w_valid_i && w_ready_o;

  // A line waits with its fields until its last beat. A release names a slot in use that is
  // not being filled, and no slot twice, as the PHY port releases only acknowledged writes.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (key_i == key_q);
    assume (key_i < WDB_IDX_W'(DEPTH));
    assume (line_beats_i >= 9'd1 && line_beats_i <= 9'd4);
    if (started_q && line_valid_q && !line_pop_q) begin
      assume (line_valid_i && line_drop_i == line_drop_q && line_beats_i == line_beats_q);
    end
    for (int p = 0; p < NUM_PC; p++) begin
      for (int f = 0; f < 2; f++) begin
        if (free_valid_i[p][f]) begin
          assume (free_idx_i[p][f] < WDB_IDX_W'(DEPTH));
          assume (!u_wdb.free_q[free_idx_i[p][f]]);
          assume (!(open_line && free_idx_i[p][f] == open_slot));
          for (int q = 0; q < NUM_PC; q++) begin
            for (int g = 0; g < 2; g++) begin
              if ((q != p || g != f) && free_valid_i[q][g]) begin
                assume (free_idx_i[q][g] != free_idx_i[p][f]);
              end
            end
          end
        end
      end
    end
  end

  bhm_wdb #(
      .DEPTH(DEPTH)
  ) u_wdb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_valid_i     (line_valid_i),
      .line_pop_o       (line_pop_o),
      .line_req_i       (line_req_i),
      .line_pc_i        (line_pc_i),
      .line_drop_i      (line_drop_i),
      .line_beats_i     (line_beats_i),
      .line_last_i      (line_last_i),
      .w_data_i         ('0),
      .w_strb_i         (w_strb_i),
      .w_last_i         (w_last_i),
      .w_valid_i        (w_valid_i),
      .w_ready_o        (w_ready_o),
      .done_ready_i     (done_ready_i),
      .done_valid_o     (done_valid_o),
      .done_req_o       (done_req_o),
      .done_pc_o        (done_pc_o),
      .done_drop_o      (done_drop_o),
      .done_empty_o     (done_empty_o),
      .done_last_o      (done_last_o),
      .merge_valid_i    ('0),
      .merge_req_i      ('0),
      .merge_ready_o    (merge_ready_o),
      .scrub_alloc_req_i(scrub_alloc_req_i),
      .scrub_alloc_gnt_o(scrub_alloc_gnt_o),
      .scrub_alloc_idx_o(scrub_alloc_idx_o),
      .rd_en_i          ('0),
      .rd_idx_i         ('0),
      .rd_half_i        ('0),
      .rd_data_o        (rd_data_o),
      .rd_ben_o         (rd_ben_o),
      .rd_poison_o      (rd_poison_o),
      .free_valid_i     (free_valid_i),
      .free_idx_i       (free_idx_i)
  );

  bhm_wdb_check #(
      .DEPTH     (DEPTH),
      .EVERY_SLOT(1'b0)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_drop_i      (line_drop_i),
      .w_valid_i        (w_valid_i),
      .w_ready_o        (w_ready_o),
      .done_valid_o     (done_valid_o),
      .done_req_o       (done_req_o),
      .done_drop_o      (done_drop_o),
      .done_empty_o     (done_empty_o),
      .scrub_alloc_gnt_o(scrub_alloc_gnt_o),
      .scrub_alloc_idx_o(scrub_alloc_idx_o),
      .free_valid_i     (free_valid_i),
      .free_idx_i       (free_idx_i),
      .free_q           (u_wdb.free_q),
      .key_i            (key_i)
  );

  // the line state that the checker keeps agrees with the unit's, which helps the proof close
  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_check.mid_line_q == !u_wdb.first_beat);
      assert (u_wdb.beat_count_q < 9'd4);
      assert ((u_check.g_slot[0].state_q == 2'd1) ==
              (!u_wdb.first_beat && !line_drop_i && u_wdb.cur_slot_q == key_i));
    end
  end

  logic unused;
  assign unused = ^{line_pop_o, done_pc_o, done_last_o, merge_ready_o, rd_data_o, rd_ben_o,
                    rd_poison_o};

endmodule
