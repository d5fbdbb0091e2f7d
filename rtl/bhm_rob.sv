`include "bhm_assert.svh"

module bhm_rob
  import bhm_pkg::*;
#(
    localparam int unsigned BEATS_W = 9
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       alloc_valid_i,
    output logic                       alloc_ready_o,
    input  logic      [  AXI_ID_W-1:0] alloc_id_i,
    input  logic      [   BEATS_W-1:0] alloc_beats_i,
    input  logic                       alloc_last_i,
    input  logic                       alloc_decerr_i,
    output logic      [ ROB_IDX_W-1:0] alloc_idx_o,
    input  logic      [    NUM_PC-1:0] line_valid_i,
    input  rob_line_t [    NUM_PC-1:0] line_i,
    output logic      [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic      [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic      [           1:0] s_axi_rresp_o,
    output logic                       s_axi_rlast_o,
    output logic                       s_axi_ruser_o,
    output logic                       s_axi_rvalid_o,
    input  logic                       s_axi_rready_i
);

  localparam int unsigned MAX_BEATS = 256;

  // entry control state
  logic [ROB_DEPTH-1:0] valid_q;
  logic [ROB_DEPTH-1:0] valid_d;
  logic [ROB_DEPTH-1:0] head_q;
  logic [ROB_DEPTH-1:0] head_d;
  logic [ROB_DEPTH-1:0] tail_q;
  logic [ROB_DEPTH-1:0] tail_d;
  logic [ROB_DEPTH-1:0] linked_q;
  logic [ROB_DEPTH-1:0] linked_d;
  logic [ROB_DEPTH-1:0] present_q;
  logic [ROB_DEPTH-1:0] present_d;
  logic [ROB_DEPTH-1:0] head_now;

  // entry allocated in the last cycle, whose ID is written a cycle late
  logic [ROB_DEPTH-1:0] new_entry_q;

  // The head flag is held in copies that each serve a quarter of the entries. They are
  // marked to keep, because synthesis otherwise joins equal registers.
  localparam int unsigned HEAD_COPIES = 4;
  localparam int unsigned COPY_ENTRIES = ROB_DEPTH / HEAD_COPIES;
  (* keep *) logic [HEAD_COPIES-1:0] new_head_q;
  logic [AXI_ID_W-1:0] new_id_q;
  logic [ROB_DEPTH-1:0][AXI_ID_W-1:0] id_now;

  // entry payload
  logic [ROB_DEPTH-1:0][AXI_ID_W-1:0] id_q;
  logic [ROB_DEPTH-1:0][BEATS_W-1:0] beats_q;
  logic [ROB_DEPTH-1:0] last_q;
  logic [ROB_DEPTH-1:0] single_q;
  logic [ROB_DEPTH-1:0] decerr_q;
  logic [ROB_DEPTH-1:0] poison_q;
  logic [ROB_DEPTH-1:0][ROB_IDX_W-1:0] next_q;

  // successor of the last pick, one-hot to keep its decode off the pick
  logic succ_valid_d;
  logic [ROB_IDX_W-1:0] succ_idx_d;
  logic [ROB_DEPTH-1:0] succ_onehot_q;

  // free entry chosen a cycle ahead
  logic free_valid_q;
  logic free_valid_d;
  logic [ROB_IDX_W-1:0] free_idx_q;
  logic [ROB_IDX_W-1:0] free_idx_d;

  logic alloc_fire;
  logic [ROB_DEPTH-1:0] alloc_onehot;
  logic [ROB_DEPTH-1:0] tail_match;
  logic [ROB_DEPTH-1:0] link;
  logic alloc_head;
  logic [ROB_DEPTH-1:0] tail_kept;

  // line write port
  logic wr_valid;
  rob_line_t wr_line;
  logic [NUM_PC:0] wr_source;
  logic [ROB_IDX_W-1:0] skid_idx;
  logic [NUM_PC:0][ROB_IDX_W-1:0] source_idx;
  logic [NUM_PC:0] source_head;
  logic [NUM_PC:0] source_linked;
  logic [NUM_PC:0] source_single;
  logic [NUM_PC:0][ROB_IDX_W-1:0] source_next;
  logic [NUM_PC:0][AXI_ID_W-1:0] source_id;
  logic [NUM_PC:0] source_last;
  logic [ROB_DEPTH-1:0] wr_onehot;
  logic wr_is_head;
  logic wr_linked;
  logic wr_single;
  logic [ROB_IDX_W-1:0] wr_next;
  logic [AXI_ID_W-1:0] wr_id;
  logic wr_last;

  // pick
  logic [ROB_DEPTH-1:0] candidate;
  logic [ROB_DEPTH-1:0] gnt;
  logic [ROB_IDX_W-1:0] gnt_idx;
  logic gnt_valid;
  logic advance;
  logic [ROB_IDX_W-1:0] gnt_idx_tree;
  logic [ROB_IDX_W-1:0] gnt_next;
  logic gnt_linked;
  logic gnt_single;
  logic [AXI_ID_W-1:0] gnt_id;
  logic gnt_last;
  logic gnt_decerr;
  logic gnt_poison;
  logic take_gnt;
  logic bypass;
  logic pick_fire;
  logic [ROB_DEPTH-1:0] pick;
  logic [ROB_IDX_W-1:0] pick_next;
  logic pick_linked;
  logic pick_single;
  logic [AXI_ID_W-1:0] pick_id;
  logic pick_last;
  logic pick_decerr;
  logic pick_poison;

  // output stage
  logic o_valid_q;
  logic o_valid_d;
  logic [ROB_DEPTH-1:0] o_entry_q;
  logic [ROB_DEPTH-1:0] o_entry_d;
  logic [BEATS_W-1:0] o_beat_q;
  logic [BEATS_W-1:0] o_beat_d;
  logic o_final_q;
  logic o_final_d;
  logic o_bypass_q;
  logic o_bypass_d;
  logic [LINE_W-1:0] o_data_q;
  logic [AXI_ID_W-1:0] o_id_q;
  logic o_last_q;
  logic o_decerr_q;
  logic o_poison_q;
  logic [BEATS_W-1:0] out_beats;
  logic beat_fire;
  logic free_fire;
  logic [ROB_DEPTH-1:0] free_onehot;

  logic ram_rd_en;
  logic [LINE_W-1:0] ram_rd_data;

  function automatic logic [ROB_DEPTH-1:0] decode(logic [ROB_IDX_W-1:0] idx);
    logic [ROB_DEPTH-1:0] onehot;
    onehot = '0;
    onehot[idx] = 1'b1;
    return onehot;
  endfunction

  function automatic logic [ROB_IDX_W-1:0] onehot_index(logic [ROB_DEPTH-1:0] onehot);
    logic [ROB_IDX_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < ROB_DEPTH; i++) begin
      if (onehot[i]) idx = idx | ROB_IDX_W'(i);
    end
    return idx;
  endfunction

  // allocation
  assign alloc_ready_o = free_valid_q;
  assign alloc_idx_o = free_idx_q;
  assign alloc_fire = alloc_valid_i && free_valid_q;
  assign alloc_onehot = decode(free_idx_q) & {ROB_DEPTH{alloc_fire}};

  // The lowest free entry is searched both after an allocation and without one, and the
  // allocation only selects between them, to keep alloc_valid_i off the search.
  logic [ROB_DEPTH-1:0] free_all;
  logic [ROB_DEPTH-1:0] free_rest;
  logic [ROB_DEPTH-1:0] first_all;
  logic [ROB_DEPTH-1:0] first_rest;
  logic [ROB_DEPTH-1:0] free_first;

  always_comb begin
    free_all     = ~valid_q;
    free_rest    = ~valid_q & ~decode(free_idx_q);
    first_all    = ROB_DEPTH'(lowest_onehot(LOWEST_W'(free_all)));
    first_rest   = ROB_DEPTH'(lowest_onehot(LOWEST_W'(free_rest)));
    free_first   = alloc_fire ? first_rest : first_all;
    free_valid_d = alloc_fire ? free_rest != '0 : free_all != '0;
    free_idx_d   = alloc_fire ? onehot_index(first_rest) : onehot_index(first_all);
  end

  // The ID is stored from a register a cycle after the allocation. This leaves alloc_id_i
  // with the tail compares alone, so the hold buffers of the short path to the ID store
  // stay off the compares.
  always_comb begin
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      id_now[k] = new_entry_q[k] ? new_id_q : id_q[k];
    end
  end

  // chain tail lookup on the live tails
  always_comb begin
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      tail_match[k] = tail_q[k] && (id_now[k] == alloc_id_i);
    end
  end

  // A tail picked in this cycle has already read its link, so the new entry starts a chain
  // and the link written into the picked tail is dropped with its linked bit.
  assign tail_kept = tail_match & ~pick;
  assign link = tail_match & {ROB_DEPTH{alloc_fire}};

  // With at most one matching tail, the new entry is a head when no tail matches or when
  // the matching tail is picked. The match is looked up under the grant and under the
  // written line apart, and the pick's two causes only select between them, which keeps
  // the fanout of the pick to every entry off the head flag.
  logic match_any;
  logic match_gnt;
  logic match_wr;

  assign match_any  = tail_match != '0;
  assign match_gnt  = (tail_match & gnt) != '0;
  assign match_wr   = (tail_match & wr_onehot) != '0;
  assign alloc_head = !match_any || (take_gnt && match_gnt) || (bypass && match_wr);

  // line write port
  bhm_rob_wr u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_valid_i(line_valid_i),
      .line_i      (line_i),
      .wr_valid_o  (wr_valid),
      .wr_line_o   (wr_line),
      .wr_source_o (wr_source),
      .skid_idx_o  (skid_idx)
  );

  // each possible source is looked up before the select, to keep the select off these paths
  always_comb begin
    source_idx[0] = skid_idx;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      source_idx[pc+1] = line_i[pc].rob_idx;
    end
    wr_onehot = '0;
    for (int unsigned s = 0; s <= NUM_PC; s++) begin
      source_head[s] = head_now[source_idx[s]] || succ_onehot_q[source_idx[s]];
      source_linked[s] = linked_q[source_idx[s]];
      source_single[s] = single_q[source_idx[s]];
      source_next[s] = next_q[source_idx[s]];
      source_id[s] = id_now[source_idx[s]];
      source_last[s] = last_q[source_idx[s]];
      wr_onehot = wr_onehot | (decode(source_idx[s]) & {ROB_DEPTH{wr_source[s]}});
    end
  end

  always_comb begin
    wr_is_head = |(wr_source & source_head);
    wr_linked  = |(wr_source & source_linked);
    wr_single  = |(wr_source & source_single);
    wr_last    = |(wr_source & source_last);
    wr_next    = '0;
    wr_id      = '0;
    for (int unsigned s = 0; s <= NUM_PC; s++) begin
      wr_next = wr_next | (source_next[s] & {ROB_IDX_W{wr_source[s]}});
      wr_id   = wr_id | (source_id[s] & {AXI_ID_W{wr_source[s]}});
    end
  end

  // pick among chain heads with data
  assign candidate = (head_now | succ_onehot_q) & present_q;
  assign advance   = !o_valid_q || (s_axi_rready_i && o_final_q);

  bhm_rr_arb #(
      .N(ROB_DEPTH)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidate),
      .advance_i(advance),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (gnt_valid)
  );

  // granted entry's fields
  always_comb begin
    gnt_next   = '0;
    gnt_linked = 1'b0;
    gnt_single = 1'b0;
    gnt_id     = '0;
    gnt_last   = 1'b0;
    gnt_decerr = 1'b0;
    gnt_poison = 1'b0;
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      if (gnt[k]) begin
        gnt_next   = gnt_next | next_q[k];
        gnt_linked = gnt_linked | linked_q[k];
        gnt_single = gnt_single | single_q[k];
        gnt_id     = gnt_id | id_now[k];
        gnt_last   = gnt_last | last_q[k];
        gnt_decerr = gnt_decerr | decerr_q[k];
        gnt_poison = gnt_poison | poison_q[k];
      end
    end
  end

  // the arbiter's own index is a priority chain over 128 requests, too slow for this loop
  assign gnt_idx_tree = onehot_index(gnt);

  // an arriving head goes straight to R when no stored line waits
  assign take_gnt = advance && gnt_valid;
  assign bypass = advance && !gnt_valid && wr_is_head;
  assign pick_fire = take_gnt || bypass;
  assign pick = (gnt & {ROB_DEPTH{take_gnt}}) | (wr_onehot & {ROB_DEPTH{bypass}});
  assign pick_next = gnt_valid ? gnt_next : wr_next;
  assign pick_linked = gnt_valid ? gnt_linked : wr_linked;
  assign pick_single = gnt_valid ? gnt_single : wr_single;

  // A bypassed line writes its poison flag in this cycle, so the flag is taken from the line.
  // A decode error entry never receives a line, so it is never bypassed.
  assign pick_id = gnt_valid ? gnt_id : wr_id;
  assign pick_last = gnt_valid ? gnt_last : wr_last;
  assign pick_decerr = gnt_valid && gnt_decerr;
  assign pick_poison = gnt_valid ? gnt_poison : wr_line.poison;

  // the successor is a candidate in the next cycle and a plain head after that
  assign succ_valid_d = pick_fire && pick_linked;
  assign succ_idx_d = pick_next;

  // entry state
  assign beat_fire = o_valid_q && s_axi_rready_i;
  assign free_fire = beat_fire && o_final_q;
  assign free_onehot = o_entry_q & {ROB_DEPTH{free_fire}};

  // The new entry's head flag is held on its own for a cycle and merged into head_q after
  // that, to keep the tail lookup's wide OR off the fanout to every head flag.
  always_comb begin
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      head_now[k] = head_q[k] || (new_entry_q[k] && new_head_q[k/COPY_ENTRIES]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      valid_d[k] = (valid_q[k] && !free_onehot[k]) || alloc_onehot[k];
      head_d[k] = (head_now[k] || succ_onehot_q[k]) && !pick[k];
      tail_d[k] = (tail_q[k] && !pick[k] && !link[k]) || alloc_onehot[k];
      linked_d[k] = (linked_q[k] || link[k]) && !pick[k] && !alloc_onehot[k];
      present_d[k] = ((present_q[k] || wr_onehot[k]) && !free_onehot[k] && !alloc_onehot[k]) ||
          (alloc_onehot[k] && alloc_decerr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      linked_q      <= '0;
      present_q     <= '0;
      new_entry_q   <= '0;
      new_head_q    <= '0;
      succ_onehot_q <= '0;
      free_valid_q  <= 1'b1;
      free_idx_q    <= '0;
    end else begin
      valid_q       <= valid_d;
      head_q        <= head_d;
      tail_q        <= tail_d;
      linked_q      <= linked_d;
      present_q     <= present_d;
      new_entry_q   <= alloc_onehot;
      new_head_q    <= {HEAD_COPIES{alloc_head}};
      succ_onehot_q <= decode(succ_idx_d) & {ROB_DEPTH{succ_valid_d}};
      free_valid_q  <= free_valid_d;
      free_idx_q    <= free_idx_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      beats_q[free_idx_q]  <= alloc_beats_i;
      last_q[free_idx_q]   <= alloc_last_i;
      single_q[free_idx_q] <= (alloc_beats_i == BEATS_W'(1));
      decerr_q[free_idx_q] <= alloc_decerr_i;
      poison_q[free_idx_q] <= 1'b0;
    end
    if (wr_valid) begin
      poison_q[wr_line.rob_idx] <= wr_line.poison;
    end
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      if (link[k]) next_q[k] <= free_idx_q;
      if (new_entry_q[k]) id_q[k] <= new_id_q;
    end
    new_id_q <= alloc_id_i;
  end

  // line data
  assign ram_rd_en = take_gnt;

  bhm_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(LINE_W)
  ) u_data (
      .clk_i    (clk_i),
      .wr_en_i  (wr_valid),
      .wr_addr_i(wr_line.rob_idx),
      .wr_data_i(wr_line.data),
      .wr_mask_i('1),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(gnt_idx_tree),
      .rd_data_o(ram_rd_data)
  );

  // The output entry is kept one-hot, which takes the grant's index encode and the decode of
  // the free off the path from the arbiter. The beat index counts up from the pick, so the
  // entry's beat count is needed only after it is registered. The R sideband fields are
  // copied at the pick to keep the output entry's select off the R ports.
  always_comb begin
    o_valid_d  = o_valid_q;
    o_entry_d  = o_entry_q;
    o_beat_d   = o_beat_q;
    o_final_d  = o_final_q;
    o_bypass_d = o_bypass_q;
    if (pick_fire) begin
      o_valid_d  = 1'b1;
      o_entry_d  = pick;
      o_beat_d   = '0;
      o_final_d  = pick_single;
      o_bypass_d = bypass;
    end else if (advance) begin
      o_valid_d = 1'b0;
    end else if (beat_fire) begin
      o_beat_d  = o_beat_q + BEATS_W'(1);
      o_final_d = (o_beat_q + BEATS_W'(2) == out_beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_valid_q  <= 1'b0;
      o_entry_q  <= '0;
      o_beat_q   <= '0;
      o_final_q  <= 1'b0;
      o_bypass_q <= 1'b0;
    end else begin
      o_valid_q  <= o_valid_d;
      o_entry_q  <= o_entry_d;
      o_beat_q   <= o_beat_d;
      o_final_q  <= o_final_d;
      o_bypass_q <= o_bypass_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_id_q     <= '0;
      o_last_q   <= 1'b0;
      o_decerr_q <= 1'b0;
      o_poison_q <= 1'b0;
    end else if (pick_fire) begin
      o_id_q     <= pick_id;
      o_last_q   <= pick_last;
      o_decerr_q <= pick_decerr;
      o_poison_q <= pick_poison;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) o_data_q <= wr_line.data;
  end

  // beat count of the output entry
  always_comb begin
    out_beats = '0;
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      if (o_entry_q[k]) out_beats = out_beats | beats_q[k];
    end
  end

  // R channel
  assign s_axi_rvalid_o = o_valid_q;
  assign s_axi_rid_o = o_id_q;
  assign s_axi_rdata_o = ({LINE_W{o_bypass_q}} & o_data_q) |
      ({LINE_W{!o_bypass_q && !o_decerr_q}} & ram_rd_data);
  assign s_axi_rresp_o = o_decerr_q ? AXI_RESP_DECERR :
      o_poison_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axi_rlast_o = o_last_q && o_final_q;
  assign s_axi_ruser_o = o_poison_q;

  // R handshake
`ifndef SYNTHESIS
  logic [AXI_ID_W+AXI_DATA_W+4-1:0] r_payload;
  assign r_payload = {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o, s_axi_ruser_o};
`endif
  `BHM_ASSERT(RValidHeld, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o)
  `BHM_ASSERT(RPayloadHeld, s_axi_rvalid_o && !s_axi_rready_i |=> $stable(r_payload))
  `BHM_ASSERT_KNOWN(RValidKnown, s_axi_rvalid_o)
  `BHM_ASSERT_KNOWN(RControlKnown, {s_axi_rid_o, s_axi_rresp_o, s_axi_rlast_o, s_axi_ruser_o})
  `BHM_ASSERT(RValidLowInReset, !rst_ni |=> !s_axi_rvalid_o, clk_i, 1'b1)
  `BHM_ASSERT(ROkayOrError, s_axi_rresp_o != AXI_RESP_EXOKAY)

  // allocation
  `BHM_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `BHM_ASSERT(
      AllocBeatsInRange,
      alloc_valid_i |-> alloc_beats_i >= BEATS_W'(1) && alloc_beats_i <= BEATS_W'(MAX_BEATS))
  `BHM_ASSERT(AllocOnceOnly, alloc_fire |-> !valid_q[free_idx_q])
  `BHM_ASSERT(OneTailPerId, $onehot0(tail_match))
  `BHM_ASSERT(HeadFlagAgrees, alloc_fire |-> alloc_head == (tail_kept == '0))
  `BHM_ASSERT(FreeIdxIsFree, free_valid_q |-> !valid_q[free_idx_q])
  `BHM_ASSERT(FreeFirstOneHot, $onehot0(free_first) && (free_first != '0) == free_valid_d)

  // lines arrive once for a waiting entry
  `BHM_ASSERT(LineForLiveEntry, wr_valid |-> valid_q[wr_line.rob_idx])
  `BHM_ASSERT(LineNotDecerr, wr_valid |-> !decerr_q[wr_line.rob_idx])
  `BHM_ASSERT(LineOnce, wr_valid |-> !present_q[wr_line.rob_idx])
  `BHM_ASSERT(NoReadOfLineBeingWritten, !(ram_rd_en && wr_valid && gnt_idx_tree == wr_line.rob_idx))
  `BHM_ASSERT(GrantIndexAgrees, gnt_valid |-> gnt_idx == gnt_idx_tree)
  `BHM_ASSERT(WriteOneHotAgrees, wr_onehot == (decode(wr_line.rob_idx) & {ROB_DEPTH{wr_valid}}))

  // chain invariants
  `BHM_ASSERT(HeadIsLive, (head_q & ~valid_q) == '0)
  `BHM_ASSERT(TailIsLive, (tail_q & ~valid_q) == '0)
  `BHM_ASSERT(HeadCopiesAgree, new_entry_q != '0 |-> new_head_q == '0 || new_head_q == '1)
  `BHM_ASSERT(NewEntryOneHot, $onehot0(new_entry_q) && (new_entry_q & head_q) == '0)
  `BHM_ASSERT(SuccessorOneHot, $onehot0(succ_onehot_q))
  `BHM_ASSERT(SuccessorIsLive, (succ_onehot_q & ~valid_q) == '0 && (succ_onehot_q & head_now) == '0)
  `BHM_ASSERT(PickIsOneHot, $onehot0(pick))
  `BHM_ASSERT(OutputEntryOneHot, o_valid_q |-> $onehot(o_entry_q))
  `BHM_ASSERT(OutputBeatInRange, o_valid_q |-> o_beat_q < out_beats)
  `BHM_ASSERT(OutputFinalAgrees, o_valid_q |-> o_final_q == (o_beat_q + BEATS_W'(1) == out_beats))
  `BHM_ASSERT(OutputEntryLive,
              o_valid_q |-> (o_entry_q & ~valid_q) == '0 && (o_entry_q & head_now) == '0)

`ifndef SYNTHESIS
  // per-ID order
  logic [ROB_DEPTH-1:0] has_waiting_pred;
  always_comb begin
    has_waiting_pred = '0;
    for (int unsigned m = 0; m < ROB_DEPTH; m++) begin
      if (valid_q[m] && linked_q[m]) has_waiting_pred[next_q[m]] = 1'b1;
    end
  end
  `BHM_ASSERT(HeadHasNoPredecessor, (has_waiting_pred & (head_now | succ_onehot_q)) == '0)
  `BHM_ASSERT(PickHasNoPredecessor, (has_waiting_pred & pick) == '0)

  // R sideband copies against the output entry
  logic [AXI_ID_W+3-1:0] entry_sideband;
  always_comb begin
    entry_sideband = '0;
    for (int unsigned k = 0; k < ROB_DEPTH; k++) begin
      if (o_entry_q[k]) begin
        entry_sideband = entry_sideband | {id_q[k], last_q[k], decerr_q[k], poison_q[k]};
      end
    end
  end
  `BHM_ASSERT(SidebandCopyAgrees,
              o_valid_q |-> {o_id_q, o_last_q, o_decerr_q, o_poison_q} == entry_sideband)
`endif

  `BHM_COVER(BypassTaken, bypass)
  `BHM_COVER(SuccessorPicked, |(pick & succ_onehot_q))
  `BHM_COVER(BufferFull, !free_valid_q)
  `BHM_COVER(RStalled, s_axi_rvalid_o && !s_axi_rready_i)

endmodule
