`include "bhm_assert.svh"

module fv_rob
  import bhm_pkg::*;
#(
    localparam int unsigned BEATS_W = 9,
    localparam int unsigned WORD_W  = 64,
    localparam int unsigned WORDS   = LINE_W / WORD_W,
    localparam int unsigned TAG_W   = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     alloc_valid_i,
    input logic      [AXI_ID_W-1:0] alloc_id_i,
    input logic      [ BEATS_W-1:0] alloc_beats_i,
    input logic                     alloc_last_i,
    input logic                     alloc_decerr_i,
    input logic      [  NUM_PC-1:0] line_valid_i,
    input rob_line_t [  NUM_PC-1:0] line_i,
    input logic                     s_axi_rready_i,
    input logic      [AXI_ID_W-1:0] key_id_i,
    input logic                     track_i
);

  logic alloc_ready_o;
  logic [ROB_IDX_W-1:0] alloc_idx_o;
  logic [AXI_ID_W-1:0] s_axi_rid_o;
  logic [AXI_DATA_W-1:0] s_axi_rdata_o;
  logic [1:0] s_axi_rresp_o;
  logic s_axi_rlast_o;
  logic s_axi_ruser_o;
  logic s_axi_rvalid_o;
  logic started_q = 1'b0;
  logic [AXI_ID_W-1:0] key_id_q;

  // entries waiting for their line, and the last cycle's lines
  logic [ROB_DEPTH-1:0] waiting_q;
  logic [ROB_DEPTH-1:0] waiting_d;
  logic [NUM_PC-1:0] line_valid_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    key_id_q  <= key_id_i;
  end

  always_comb begin
    waiting_d = waiting_q;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      if (line_valid_i[pc]) waiting_d[line_i[pc].rob_idx] = 1'b0;
    end
    if (alloc_valid_i && alloc_ready_o && !alloc_decerr_i) waiting_d[alloc_idx_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q    <= '0;
      line_valid_q <= '0;
    end else begin
      waiting_q    <= waiting_d;
      line_valid_q <= line_valid_i;
    end
  end

  // a line arrives once for an allocated entry without a decode error, each pseudo
  // channel at most every other cycle. Only the low bits of each word vary, which is enough
  // to tell lines and words apart and keeps the solver off the full 512 bits.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (key_id_i == key_id_q);
    assume (!alloc_valid_i || (alloc_beats_i >= BEATS_W'(1) && alloc_beats_i <= BEATS_W'(256)));
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      assume (!line_valid_i[pc] || waiting_q[line_i[pc].rob_idx]);
      assume (!(line_valid_i[pc] && line_valid_q[pc]));
      for (int unsigned w = 0; w < WORDS; w++) begin
        assume (line_i[pc].data[w*WORD_W+TAG_W+:WORD_W-TAG_W] == '0);
      end
    end
    assume (!(line_valid_i[0] && line_valid_i[1] && line_i[0].rob_idx == line_i[1].rob_idx));
  end

  bhm_rob u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_ready_o (alloc_ready_o),
      .alloc_id_i    (alloc_id_i),
      .alloc_beats_i (alloc_beats_i),
      .alloc_last_i  (alloc_last_i),
      .alloc_decerr_i(alloc_decerr_i),
      .alloc_idx_o   (alloc_idx_o),
      .line_valid_i  (line_valid_i),
      .line_i        (line_i),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o),
      .s_axi_ruser_o (s_axi_ruser_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i)
  );

  bhm_rob_check #(
      .FIRST_ALLOC(1'b0)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_ready_o (alloc_ready_o),
      .alloc_id_i    (alloc_id_i),
      .alloc_beats_i (alloc_beats_i),
      .alloc_last_i  (alloc_last_i),
      .alloc_decerr_i(alloc_decerr_i),
      .alloc_idx_o   (alloc_idx_o),
      .line_valid_i  (line_valid_i),
      .line_i        (line_i),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o),
      .s_axi_ruser_o (s_axi_ruser_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .key_id_i      (key_id_i),
      .track_i       (track_i)
  );

endmodule
