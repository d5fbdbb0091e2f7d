`include "bhm_assert.svh"

module bhm_host_port
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input cfg_map_t cfg_map_i,

    // AXI4 write address
    input  logic [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           7:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_awlock_i,
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,

    // AXI4 write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,

    // AXI4 write response
    output logic [AXI_ID_W-1:0] s_axi_bid_o,
    output logic [         1:0] s_axi_bresp_o,
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,

    // AXI4 read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [           7:0] s_axi_arlen_i,
    input  logic [           2:0] s_axi_arsize_i,
    input  logic [           1:0] s_axi_arburst_i,
    input  logic                  s_axi_arlock_i,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,

    // reorder buffer allocation
    output logic                 rob_alloc_valid_o,
    input  logic                 rob_alloc_ready_i,
    output logic [ AXI_ID_W-1:0] rob_alloc_id_o,
    output logic [          8:0] rob_alloc_beats_o,
    output logic                 rob_alloc_last_o,
    output logic                 rob_alloc_decerr_o,
    input  logic [ROB_IDX_W-1:0] rob_alloc_idx_i,

    // line requests, one lane per pseudo channel
    output logic      [NUM_PC-1:0] ins_valid_o,
    output line_req_t [NUM_PC-1:0] ins_req_o,
    input  logic      [NUM_PC-1:0] ins_ready_i,

    // write data reads and slot release, [pc][0] acknowledged writes and
    // [pc][1] scrub entries that wrote nothing
    input  logic [NUM_PC-1:0]                                     wdb_rd_en_i,
    input  logic [NUM_PC-1:0][      WDB_IDX_W-1:0]                wdb_rd_idx_i,
    input  logic [NUM_PC-1:0]                                     wdb_rd_half_i,
    output logic [NUM_PC-1:0][        BURST_W-1:0]                wdb_rd_data_o,
    output logic [NUM_PC-1:0][    BURST_BYTES-1:0]                wdb_rd_ben_o,
    output logic [NUM_PC-1:0][WORDS_PER_BURST-1:0]                wdb_rd_poison_o,
    input  logic [NUM_PC-1:0][                1:0]                wdb_free_valid_i,
    input  logic [NUM_PC-1:0][                1:0][WDB_IDX_W-1:0] wdb_free_idx_i,

    // merges of corrected old lines into write-buffer slots
    input  logic       [NUM_PC-1:0] merge_valid_i,
    input  merge_req_t [NUM_PC-1:0] merge_req_i,
    output logic       [NUM_PC-1:0] merge_ready_o,

    // write-buffer slot for a scrub entry
    input  logic                 scrub_alloc_req_i,
    output logic                 scrub_alloc_gnt_o,
    output logic [WDB_IDX_W-1:0] scrub_alloc_idx_o
);

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned WLINE_DEPTH = 4;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned B_DEPTH = 16;

  `BHM_ASSERT_INIT(TwoChannels, NUM_PC == 2)

  typedef struct packed {
    line_req_t          req;
    logic               pc;
    logic               drop;
    logic [BEATS_W-1:0] beats;
    logic               last;
  } wline_t;

  typedef struct packed {
    line_req_t req;
    logic      pc;
    logic      drop;
    logic      empty;
    logic      last;
  } out_entry_t;

  // exclusive accesses are served as normal ones and answered OKAY
  logic unused_lock;
  assign unused_lock = s_axi_awlock_i ^ s_axi_arlock_i;

  // read splitter and map
  logic                   ar_line_valid;
  logic                   ar_line_ready;
  logic [   AXI_ID_W-1:0] ar_line_id;
  logic [LINE_ADDR_W-1:0] ar_line_addr;
  logic [    BEATS_W-1:0] ar_line_beats;
  logic                   ar_line_last;
  logic                   ar_pc;
  logic [ MAX_BANK_W-1:0] ar_bank;
  logic [  MAX_ROW_W-1:0] ar_row;
  logic [     SLOT_W-1:0] ar_slot;
  logic                   ar_hole;
  logic                   ar_out_of_range;

  bhm_axi_split u_ar_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_id_i     (s_axi_arid_i),
      .ax_addr_i   (s_axi_araddr_i),
      .ax_len_i    (s_axi_arlen_i),
      .ax_size_i   (s_axi_arsize_i),
      .ax_burst_i  (s_axi_arburst_i),
      .ax_valid_i  (s_axi_arvalid_i),
      .ax_ready_o  (s_axi_arready_o),
      .line_valid_o(ar_line_valid),
      .line_ready_i(ar_line_ready),
      .line_id_o   (ar_line_id),
      .line_addr_o (ar_line_addr),
      .line_beats_o(ar_line_beats),
      .line_last_o (ar_line_last)
  );

  bhm_addr_map #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_ar_map (
      .cfg_map_i     (cfg_map_i),
      .line_addr_i   (ar_line_addr),
      .pc_o          (ar_pc),
      .bank_o        (ar_bank),
      .row_o         (ar_row),
      .slot_o        (ar_slot),
      .hole_o        (ar_hole),
      .out_of_range_o(ar_out_of_range)
  );

  // write splitter and map
  logic                   b_room;
  logic                   aw_split_ready;
  logic                   aw_line_valid;
  logic                   aw_line_ready;
  logic [   AXI_ID_W-1:0] aw_line_id;
  logic [LINE_ADDR_W-1:0] aw_line_addr;
  logic [    BEATS_W-1:0] aw_line_beats;
  logic                   aw_line_last;
  logic                   aw_pc;
  logic [ MAX_BANK_W-1:0] aw_bank;
  logic [  MAX_ROW_W-1:0] aw_row;
  logic [     SLOT_W-1:0] aw_slot;
  logic                   aw_hole;
  logic                   aw_out_of_range;

  assign s_axi_awready_o = aw_split_ready && b_room;

  // the write response takes its ID at the AW handshake
  logic unused_aw_line_id;
  assign unused_aw_line_id = ^aw_line_id;

  bhm_axi_split u_aw_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_id_i     (s_axi_awid_i),
      .ax_addr_i   (s_axi_awaddr_i),
      .ax_len_i    (s_axi_awlen_i),
      .ax_size_i   (s_axi_awsize_i),
      .ax_burst_i  (s_axi_awburst_i),
      .ax_valid_i  (s_axi_awvalid_i && b_room),
      .ax_ready_o  (aw_split_ready),
      .line_valid_o(aw_line_valid),
      .line_ready_i(aw_line_ready),
      .line_id_o   (aw_line_id),
      .line_addr_o (aw_line_addr),
      .line_beats_o(aw_line_beats),
      .line_last_o (aw_line_last)
  );

  bhm_addr_map #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_aw_map (
      .cfg_map_i     (cfg_map_i),
      .line_addr_i   (aw_line_addr),
      .pc_o          (aw_pc),
      .bank_o        (aw_bank),
      .row_o         (aw_row),
      .slot_o        (aw_slot),
      .hole_o        (aw_hole),
      .out_of_range_o(aw_out_of_range)
  );

  // write lines waiting for their data
  wline_t wline_in;
  logic [$clog2(WLINE_DEPTH+1)-1:0] unused_wline_count;
  wline_t wline;
  logic wline_full;
  logic wline_empty;
  logic wline_pop;

  always_comb begin
    wline_in          = '0;
    wline_in.req.bank = aw_bank;
    wline_in.req.row  = aw_row;
    wline_in.req.slot = aw_slot;
    wline_in.pc       = aw_pc;
    wline_in.drop     = aw_hole || aw_out_of_range;
    wline_in.beats    = aw_line_beats;
    wline_in.last     = aw_line_last;
  end

  assign aw_line_ready = !wline_full;

  bhm_fifo #(
      .WIDTH($bits(wline_t)),
      .DEPTH(WLINE_DEPTH)
  ) u_wline_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (aw_line_valid && aw_line_ready),
      .data_i (wline_in),
      .pop_i  (wline_pop),
      .data_o (wline),
      .full_o (wline_full),
      .empty_o(wline_empty),
      .count_o(unused_wline_count)
  );

  // write data buffer
  logic                                  done_room;
  logic                                  done_valid;
  out_entry_t                            done_entry;
  logic       [$clog2(DONE_DEPTH+1)-1:0] unused_done_count;
  out_entry_t                            done_head;
  logic                                  done_full;
  logic                                  done_empty;
  logic                                  done_pop;

  assign done_room = !done_full;

  bhm_wdb u_wdb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_valid_i     (!wline_empty),
      .line_pop_o       (wline_pop),
      .line_req_i       (wline.req),
      .line_pc_i        (wline.pc),
      .line_drop_i      (wline.drop),
      .line_beats_i     (wline.beats),
      .line_last_i      (wline.last),
      .w_data_i         (s_axi_wdata_i),
      .w_strb_i         (s_axi_wstrb_i),
      .w_last_i         (s_axi_wlast_i),
      .w_valid_i        (s_axi_wvalid_i),
      .w_ready_o        (s_axi_wready_o),
      .done_ready_i     (done_room),
      .done_valid_o     (done_valid),
      .done_req_o       (done_entry.req),
      .done_pc_o        (done_entry.pc),
      .done_drop_o      (done_entry.drop),
      .done_empty_o     (done_entry.empty),
      .done_last_o      (done_entry.last),
      .merge_valid_i    (merge_valid_i),
      .merge_req_i      (merge_req_i),
      .merge_ready_o    (merge_ready_o),
      .scrub_alloc_req_i(scrub_alloc_req_i),
      .scrub_alloc_gnt_o(scrub_alloc_gnt_o),
      .scrub_alloc_idx_o(scrub_alloc_idx_o),
      .rd_en_i          (wdb_rd_en_i),
      .rd_idx_i         (wdb_rd_idx_i),
      .rd_half_i        (wdb_rd_half_i),
      .rd_data_o        (wdb_rd_data_o),
      .rd_ben_o         (wdb_rd_ben_o),
      .rd_poison_o      (wdb_rd_poison_o),
      .free_valid_i     (wdb_free_valid_i),
      .free_idx_i       (wdb_free_idx_i)
  );

  bhm_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (done_valid),
      .data_i (done_entry),
      .pop_i  (done_pop),
      .data_o (done_head),
      .full_o (done_full),
      .empty_o(done_empty),
      .count_o(unused_done_count)
  );

  // read lines and complete write lines take turns, and a read that has been
  // offered keeps its turn so that the allocation request stays valid
  logic prefer_read_q;
  logic prefer_read_d;
  logic read_turn;
  logic read_fire;
  logic write_fire;
  logic out_full;
  logic out_empty;
  logic out_push;
  logic out_pop;
  out_entry_t read_entry;
  out_entry_t out_in;
  out_entry_t out_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] unused_out_count;

  assign read_turn          = done_empty || prefer_read_q;
  assign rob_alloc_valid_o  = ar_line_valid && !out_full && read_turn;
  assign rob_alloc_id_o     = ar_line_id;
  assign rob_alloc_beats_o  = ar_line_beats;
  assign rob_alloc_last_o   = ar_line_last;
  assign rob_alloc_decerr_o = ar_hole || ar_out_of_range;
  assign ar_line_ready      = rob_alloc_ready_i && !out_full && read_turn;

  assign read_fire          = rob_alloc_valid_o && rob_alloc_ready_i;
  assign write_fire         = !done_empty && !out_full && !rob_alloc_valid_o;
  assign done_pop           = write_fire;

  always_comb begin
    prefer_read_d = prefer_read_q;
    if (read_fire) prefer_read_d = 1'b0;
    else if (write_fire || rob_alloc_valid_o) prefer_read_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prefer_read_q <= 1'b0;
    else prefer_read_q <= prefer_read_d;
  end

  // decode errors on reads go to the reorder buffer only
  always_comb begin
    read_entry             = '0;
    read_entry.req.bank    = ar_bank;
    read_entry.req.row     = ar_row;
    read_entry.req.slot    = ar_slot;
    read_entry.req.rob_idx = rob_alloc_idx_i;
    read_entry.pc          = ar_pc;
  end

  assign out_push = (read_fire && !rob_alloc_decerr_o) || write_fire;
  assign out_in   = read_fire ? read_entry : done_head;

  bhm_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (out_push),
      .data_i (out_in),
      .pop_i  (out_pop),
      .data_o (out_head),
      .full_o (out_full),
      .empty_o(out_empty),
      .count_o(unused_out_count)
  );

  // queue insert, dropped and empty write lines leave without a request
  logic out_skip;

  assign out_skip = out_head.drop || out_head.empty;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PC; p++) begin
      ins_valid_o[p] = !out_empty && !out_skip && (out_head.pc == 1'(p));
      ins_req_o[p]   = out_head.req;
    end
  end

  assign out_pop = !out_empty && (out_skip || ins_ready_i[out_head.pc]);

  // write responses
  bhm_bresp #(
      .DEPTH(B_DEPTH)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (s_axi_awvalid_i && s_axi_awready_o),
      .alloc_id_i    (s_axi_awid_i),
      .alloc_room_o  (b_room),
      .retire_valid_i(out_pop && out_head.req.write),
      .retire_last_i (out_head.last),
      .retire_drop_i (out_head.drop),
      .b_id_o        (s_axi_bid_o),
      .b_resp_o      (s_axi_bresp_o),
      .b_valid_o     (s_axi_bvalid_o),
      .b_ready_i     (s_axi_bready_i)
  );

  // handshakes
  for (genvar p = 0; p < NUM_PC; p++) begin : g_lane
    `BHM_ASSERT(InsValidHeld, ins_valid_o[p] && !ins_ready_i[p] |=> ins_valid_o[p])
    `BHM_ASSERT(InsReqStable, ins_valid_o[p] && !ins_ready_i[p] |=> $stable(ins_req_o[p]))
    `BHM_ASSERT(InsWriteNoRobIndex,
                ins_valid_o[p] && ins_req_o[p].write |-> ins_req_o[p].rob_idx == '0)
  end

  `BHM_ASSERT(InsOneLane, $onehot0(ins_valid_o))
  `BHM_ASSERT(RobAllocHeld, rob_alloc_valid_o && !rob_alloc_ready_i |=> rob_alloc_valid_o)
  `BHM_ASSERT(RobAllocStable, rob_alloc_valid_o && !rob_alloc_ready_i |=> $stable
                              ({rob_alloc_id_o, rob_alloc_beats_o, rob_alloc_last_o,
                                rob_alloc_decerr_o}))
  `BHM_ASSERT(OneLinePerCycle, !(read_fire && write_fire))
  `BHM_ASSERT(WriteOrderKept, done_valid |-> !done_full)
  `BHM_ASSERT(EmptyOnlyWrites,
              !out_empty && out_head.empty |-> out_head.req.write && !out_head.drop)
  `BHM_ASSERT_KNOWN(ReadyKnown, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o})
  `BHM_ASSERT_KNOWN(InsValidKnown, ins_valid_o)
  `BHM_ASSERT_KNOWN(RobAllocValidKnown, rob_alloc_valid_o)
  `BHM_ASSERT(ReadyLowInReset, !rst_ni |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o,
              clk_i, 1'b1)
  `BHM_COVER(ReadWhileWriteWaits, read_fire && !wline_empty && !s_axi_wvalid_i)
  `BHM_COVER(EmptyLineRetired, out_pop && out_head.empty)

endmodule
