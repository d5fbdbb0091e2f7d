`include "bhm_assert.svh"

module bhm_rob_wr
  import bhm_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic      [   NUM_PC-1:0] line_valid_i,
    input  rob_line_t [   NUM_PC-1:0] line_i,
    output logic                      wr_valid_o,
    output rob_line_t                 wr_line_o,
    output logic      [     NUM_PC:0] wr_source_o,
    output logic      [ROB_IDX_W-1:0] skid_idx_o
);

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SOURCES = SKID_DEPTH + NUM_PC;
  localparam int unsigned RANK_W = $clog2(SOURCES + 1);

  `BHM_ASSERT_INIT(TwoPseudoChannels, NUM_PC == 2)

  rob_line_t [SKID_DEPTH-1:0] skid_q;
  rob_line_t [SKID_DEPTH-1:0] skid_d;
  logic [SKID_DEPTH-1:0] skid_valid_q;
  logic [SKID_DEPTH-1:0] skid_valid_d;

  // The head's index addresses every lookup of the entry state, so it is held in a
  // register of its own to keep that fanout off the skid data.
  logic [ROB_IDX_W-1:0] skid_idx_q;

  rob_line_t [SOURCES-1:0] source;
  logic [SOURCES-1:0] source_valid;
  logic [RANK_W-1:0] rank;

  // skid entries are older than the lines arriving now
  always_comb begin
    source[0] = skid_q[0];
    source[1] = skid_q[1];
    source[2] = line_i[0];
    source[3] = line_i[1];
    source_valid[0] = skid_valid_q[0];
    source_valid[1] = skid_valid_q[1];
    source_valid[2] = line_valid_i[0];
    source_valid[3] = line_valid_i[1];
  end

  // oldest line to the write port, the rest to the skid in order
  always_comb begin
    wr_valid_o = 1'b0;
    wr_line_o  = '0;
    skid_d     = skid_q;
    rank       = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (source_valid[s]) begin
        if (rank == RANK_W'(0)) begin
          wr_valid_o = 1'b1;
          wr_line_o  = source[s];
        end else if (rank == RANK_W'(1)) begin
          skid_d[0] = source[s];
        end else begin
          skid_d[1] = source[s];
        end
        rank = rank + RANK_W'(1);
      end
    end
    skid_valid_d[0] = rank >= RANK_W'(2);
    skid_valid_d[1] = rank >= RANK_W'(3);
  end

  // write source as a one-hot of skid head, pseudo channel 0 and 1
  assign wr_source_o[0] = source_valid[0];
  assign wr_source_o[1] = !source_valid[0] && line_valid_i[0];
  assign wr_source_o[2] = !source_valid[0] && !line_valid_i[0] && line_valid_i[1];
  assign skid_idx_o = skid_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= '0;
      skid_idx_q   <= '0;
    end else begin
      skid_valid_q <= skid_valid_d;
      skid_idx_q   <= skid_d[0].rob_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    skid_q <= skid_d;
  end

  // skid bound and arrival rules
  `BHM_ASSERT(SkidNoOverflow, rank <= RANK_W'(SKID_DEPTH + 1))
  `BHM_ASSERT(SkidFilledInOrder, skid_valid_q[1] |-> skid_valid_q[0])
  `BHM_ASSERT(SkidIndexAgrees, skid_valid_q[0] |-> skid_idx_q == skid_q[0].rob_idx)
  `BHM_ASSERT(LinesDistinct, !(&line_valid_i) || (line_i[0].rob_idx != line_i[1].rob_idx))
  `BHM_ASSERT_KNOWN(LineValidKnown, line_valid_i)
  `BHM_ASSERT(SourceMatchesWrite, wr_valid_o == (wr_source_o != '0))
  `BHM_COVER(SkidFull, &skid_valid_q)
  `BHM_COVER(BothArrive, &line_valid_i)

endmodule
