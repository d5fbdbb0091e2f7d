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
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned WRITE_DEPTH = 4;
  localparam int unsigned B_DEPTH = 16;
  localparam int unsigned TAG_W = $clog2(B_DEPTH);
  localparam int unsigned RETIRE_PORTS = NUM_PC + 1;
  localparam int unsigned PENDING_W = $clog2(WLINE_DEPTH + NUM_PC * WRITE_DEPTH + 2);
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned WAIT_LIMIT = 4;
  localparam int unsigned BURST_LINES_MAX = 256;
  localparam int unsigned WAIT_W = $clog2(B_DEPTH * BURST_LINES_MAX + 1);

  `BHM_ASSERT_INIT(TwoChannels, NUM_PC == 2)

  typedef struct packed {
    line_req_t          req;
    logic               pc;
    logic               drop;
    logic [BEATS_W-1:0] beats;
    logic               last;
    logic [TAG_W-1:0]   tag;
  } wline_t;

  typedef struct packed {
    logic [MAX_BANK_W-1:0] bank;
    logic [MAX_ROW_W-1:0]  row;
    logic [SLOT_W-1:0]     slot;
    logic [ROB_IDX_W-1:0]  rob_idx;
  } read_entry_t;

  typedef struct packed {
    logic [WORDS_PER_LINE-1:0] word_full;
    logic [WORDS_PER_LINE-1:0] word_part;
    logic [MAX_BANK_W-1:0]     bank;
    logic [MAX_ROW_W-1:0]      row;
    logic [SLOT_W-1:0]         slot;
    logic [WDB_IDX_W-1:0]      wdb_idx;
    logic [TAG_W-1:0]          tag;
  } write_entry_t;

  // exclusive accesses are served as normal ones and answered OKAY
  logic unused_lock;
  assign unused_lock = s_axi_awlock_i ^ s_axi_arlock_i;

  // read splitter and map
  logic [    BEATS_W-1:0] unused_ar_lines;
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
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ax_id_i      (s_axi_arid_i),
      .ax_addr_i    (s_axi_araddr_i),
      .ax_len_i     (s_axi_arlen_i),
      .ax_size_i    (s_axi_arsize_i),
      .ax_burst_i   (s_axi_arburst_i),
      .ax_valid_i   (s_axi_arvalid_i),
      .ax_ready_o   (s_axi_arready_o),
      .taken_lines_o(unused_ar_lines),
      .line_valid_o (ar_line_valid),
      .line_ready_i (ar_line_ready),
      .line_id_o    (ar_line_id),
      .line_addr_o  (ar_line_addr),
      .line_beats_o (ar_line_beats),
      .line_last_o  (ar_line_last)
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
  logic                   aw_take;
  logic                   aw_fire;
  logic [    BEATS_W-1:0] aw_lines;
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

  assign s_axi_awready_o = aw_split_ready && aw_take;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;

  // the write response takes its ID at the AW handshake
  logic unused_aw_line_id;
  assign unused_aw_line_id = ^aw_line_id;

  // the splitter holds every open burst, so only the response table and the
  // data wait below stop AW
  bhm_axi_split #(
      .DEPTH(B_DEPTH)
  ) u_aw_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ax_id_i      (s_axi_awid_i),
      .ax_addr_i    (s_axi_awaddr_i),
      .ax_len_i     (s_axi_awlen_i),
      .ax_size_i    (s_axi_awsize_i),
      .ax_burst_i   (s_axi_awburst_i),
      .ax_valid_i   (s_axi_awvalid_i && aw_take),
      .ax_ready_o   (aw_split_ready),
      .taken_lines_o(aw_lines),
      .line_valid_o (aw_line_valid),
      .line_ready_i (aw_line_ready),
      .line_id_o    (aw_line_id),
      .line_addr_o  (aw_line_addr),
      .line_beats_o (aw_line_beats),
      .line_last_o  (aw_line_last)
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
  logic [$clog2(WLINE_DEPTH+1)-1:0] wline_count;
  wline_t wline;
  logic wline_full;
  logic wline_empty;
  logic wline_pop;
  logic aw_split_fire;
  logic [TAG_W-1:0] split_tag;

  assign aw_line_ready = !wline_full;
  assign aw_split_fire = aw_line_valid && aw_line_ready;

  always_comb begin
    wline_in          = '0;
    wline_in.req.bank = aw_bank;
    wline_in.req.row  = aw_row;
    wline_in.req.slot = aw_slot;
    wline_in.pc       = aw_pc;
    wline_in.drop     = aw_hole || aw_out_of_range;
    wline_in.beats    = aw_line_beats;
    wline_in.last     = aw_line_last;
    wline_in.tag      = split_tag;
  end

  bhm_fifo #(
      .WIDTH($bits(wline_t)),
      .DEPTH(WLINE_DEPTH)
  ) u_wline_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (aw_split_fire),
      .data_i (wline_in),
      .pop_i  (wline_pop),
      .data_o (wline),
      .full_o (wline_full),
      .empty_o(wline_empty),
      .count_o(wline_count)
  );

  // write data buffer, and room for the line in its channel's write FIFO
  logic [NUM_PC-1:0] write_full;
  logic done_room;
  logic done_valid;
  line_req_t done_req;
  logic done_pc;
  logic done_drop;
  logic done_empty;
  logic done_retire;
  logic unused_done_last;

  // the lane sets the write flag and a zero reorder-buffer index itself
  logic unused_done_fields;
  assign unused_done_fields = done_req.write ^ (^done_req.rob_idx);

  assign done_room = wline.drop || !write_full[wline.pc];
  assign done_retire = done_valid && (done_drop || done_empty);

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
      .done_req_o       (done_req),
      .done_pc_o        (done_pc),
      .done_drop_o      (done_drop),
      .done_empty_o     (done_empty),
      .done_last_o      (unused_done_last),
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

  // Lines accepted on AW and not yet complete on W. Once W stops at a line
  // without room in its channel, AW takes no burst while four of them wait.
  // A burst's lines are counted a cycle after its handshake, to keep the AW
  // ports off the count, so AW also waits in that cycle while W is stopped.
  logic [WAIT_W-1:0] wait_lines_q;
  logic [WAIT_W-1:0] wait_lines_d;
  logic wait_full_q;
  logic aw_fire_q;
  logic w_stopped;

  assign w_stopped = !wline_empty && !done_room;
  assign aw_take = b_room && !(w_stopped && (wait_full_q || aw_fire_q));
  assign wait_lines_d = wait_lines_q + (aw_fire_q ? WAIT_W'(aw_lines) : '0) - WAIT_W'(wline_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_lines_q <= '0;
      wait_full_q  <= 1'b0;
      aw_fire_q    <= 1'b0;
    end else begin
      wait_lines_q <= wait_lines_d;
      wait_full_q  <= wait_lines_d >= WAIT_W'(WAIT_LIMIT);
      aw_fire_q    <= aw_fire;
    end
  end

  // Read lines allocate in split order and need room only in the read FIFO
  // of their own channel. A decode error goes to the reorder buffer alone,
  // but it still waits for that room to keep the map's range check off the
  // allocation request.
  logic [NUM_PC-1:0] read_full;
  logic read_room;
  read_entry_t read_in;
  write_entry_t write_in;

  assign rob_alloc_decerr_o = ar_hole || ar_out_of_range;
  assign read_room          = !read_full[ar_pc];
  assign rob_alloc_valid_o  = ar_line_valid && read_room;
  assign rob_alloc_id_o     = ar_line_id;
  assign rob_alloc_beats_o  = ar_line_beats;
  assign rob_alloc_last_o   = ar_line_last;
  assign ar_line_ready      = rob_alloc_ready_i && read_room;

  always_comb begin
    read_in.bank    = ar_bank;
    read_in.row     = ar_row;
    read_in.slot    = ar_slot;
    read_in.rob_idx = rob_alloc_idx_i;
  end

  always_comb begin
    write_in.word_full = done_req.word_full;
    write_in.word_part = done_req.word_part;
    write_in.bank      = done_req.bank;
    write_in.row       = done_req.row;
    write_in.slot      = done_req.slot;
    write_in.wdb_idx   = done_req.wdb_idx;
    write_in.tag       = wline.tag;
  end

  // write lines retire as they enter a queue, or after their last beat when
  // dropped or empty
  logic [RETIRE_PORTS-1:0] retire_valid;
  logic [RETIRE_PORTS-1:0][TAG_W-1:0] retire_tag;
  logic [NUM_PC-1:0] read_push;
  logic [NUM_PC-1:0] write_push;
  logic [NUM_PC-1:0] ins_fire;
  logic [NUM_PC-1:0] out_read;
  logic [NUM_PC-1:0] out_write;
  logic [NUM_PC-1:0][WRITE_COUNT_W-1:0] write_count;

  // one insert path per pseudo channel
  for (genvar p = 0; p < NUM_PC; p++) begin : g_pc
    read_entry_t read_head;
    write_entry_t write_head;
    logic read_empty;
    logic write_empty;
    logic [READ_COUNT_W-1:0] read_count;
    logic unused_read_full;
    logic unused_write_full;
    read_entry_t read_line;
    write_entry_t write_line;
    logic read_offer;
    logic write_offer;
    logic load;
    logic load_write;
    logic read_pop;
    logic write_pop;
    logic read_enter;
    logic write_enter;
    logic write_turn_q;
    logic out_valid_q;
    logic out_write_q;
    line_req_t out_req_q;
    line_req_t out_req_d;
    logic [TAG_W-1:0] out_tag_q;
    logic [TAG_W-1:0] out_tag_d;

    assign read_push[p]  = ar_line_valid && rob_alloc_ready_i && !read_full[p] && ar_pc == 1'(p) &&
        !rob_alloc_decerr_o;
    assign write_push[p] = done_valid && !done_drop && !done_empty && done_pc == 1'(p);

    // The output stage counts against the FIFO of its kind, so the channel
    // still absorbs four lines of each kind.
    assign out_read[p] = out_valid_q && !out_write_q;
    assign out_write[p] = out_valid_q && out_write_q;
    assign read_full[p] = read_count + READ_COUNT_W'(out_read[p]) >= READ_COUNT_W'(READ_DEPTH);
    assign write_full[p] = write_count[p] + WRITE_COUNT_W'(out_write[p]) >=
        WRITE_COUNT_W'(WRITE_DEPTH);

    // Reads and writes take turns when both wait. A line arriving at an
    // empty FIFO goes straight to the output stage when the stage is free.
    assign read_offer = !read_empty || read_push[p];
    assign write_offer = !write_empty || write_push[p];
    assign load = (!out_valid_q || ins_ready_i[p]) && (read_offer || write_offer);
    assign load_write = write_offer && (!read_offer || write_turn_q);
    assign read_pop = load && !load_write && !read_empty;
    assign write_pop = load && load_write && !write_empty;
    assign read_enter = read_push[p] && !(load && !load_write && read_empty);
    assign write_enter = write_push[p] && !(load && load_write && write_empty);

    bhm_fifo #(
        .WIDTH($bits(read_entry_t)),
        .DEPTH(READ_DEPTH)
    ) u_read_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (read_enter),
        .data_i (read_in),
        .pop_i  (read_pop),
        .data_o (read_head),
        .full_o (unused_read_full),
        .empty_o(read_empty),
        .count_o(read_count)
    );

    bhm_fifo #(
        .WIDTH($bits(write_entry_t)),
        .DEPTH(WRITE_DEPTH)
    ) u_write_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (write_enter),
        .data_i (write_in),
        .pop_i  (write_pop),
        .data_o (write_head),
        .full_o (unused_write_full),
        .empty_o(write_empty),
        .count_o(write_count[p])
    );

    // output stage
    assign read_line  = read_empty ? read_in : read_head;
    assign write_line = write_empty ? write_in : write_head;

    always_comb begin
      out_req_d = '0;
      out_tag_d = write_line.tag;
      if (load_write) begin
        out_req_d.write     = 1'b1;
        out_req_d.word_full = write_line.word_full;
        out_req_d.word_part = write_line.word_part;
        out_req_d.bank      = write_line.bank;
        out_req_d.row       = write_line.row;
        out_req_d.slot      = write_line.slot;
        out_req_d.wdb_idx   = write_line.wdb_idx;
      end else begin
        out_req_d.bank    = read_line.bank;
        out_req_d.row     = read_line.row;
        out_req_d.slot    = read_line.slot;
        out_req_d.rob_idx = read_line.rob_idx;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_turn_q <= 1'b0;
        out_valid_q  <= 1'b0;
        out_write_q  <= 1'b0;
      end else begin
        if (load) begin
          write_turn_q <= !load_write;
          out_write_q  <= load_write;
          out_valid_q  <= 1'b1;
        end else if (ins_fire[p]) begin
          out_valid_q <= 1'b0;
        end
      end
    end

    // The request is left without a reset, because the flops with one are too weak for the
    // queue's fanout. It is only read behind the valid flag.
    always_ff @(posedge clk_i) begin
      if (load) begin
        out_req_q <= out_req_d;
        out_tag_q <= out_tag_d;
      end
    end

    assign ins_valid_o[p] = out_valid_q;
    assign ins_req_o[p]   = out_req_q;
    assign ins_fire[p]    = out_valid_q && ins_ready_i[p];

    assign retire_valid[p] = ins_fire[p] && out_write_q;
    assign retire_tag[p]   = out_tag_q;
  end

  // A dropped or empty line retires a cycle after its last beat, to keep
  // the W handshake off the response flags.
  logic done_retire_q;
  logic [TAG_W-1:0] done_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_retire_q <= 1'b0;
      done_tag_q    <= '0;
    end else begin
      done_retire_q <= done_retire;
      done_tag_q    <= wline.tag;
    end
  end

  assign retire_valid[NUM_PC] = done_retire_q;
  assign retire_tag[NUM_PC]   = done_tag_q;

  // write responses
  bhm_bresp #(
      .DEPTH    (B_DEPTH),
      .PORTS    (RETIRE_PORTS),
      .PENDING_W(PENDING_W)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (s_axi_awvalid_i && s_axi_awready_o),
      .alloc_id_i    (s_axi_awid_i),
      .alloc_room_o  (b_room),
      .split_valid_i (aw_split_fire),
      .split_last_i  (aw_line_last),
      .split_drop_i  (aw_hole || aw_out_of_range),
      .split_tag_o   (split_tag),
      .retire_valid_i(retire_valid),
      .retire_tag_i  (retire_tag),
      .b_id_o        (s_axi_bid_o),
      .b_resp_o      (s_axi_bresp_o),
      .b_valid_o     (s_axi_bvalid_o),
      .b_ready_i     (s_axi_bready_i)
  );

`ifndef SYNTHESIS
  // Reference counts for the order assertions. Every read line is numbered
  // at its reorder-buffer allocation and every write line at its last beat,
  // and each channel must insert both kinds in rising number.
  localparam int unsigned ROB_ENTRIES = 2 ** ROB_IDX_W;
  localparam int unsigned SLOTS = 2 ** WDB_IDX_W;

  int unsigned read_number_q;
  int unsigned write_number_q;
  int unsigned read_number_of[ROB_ENTRIES];
  int unsigned write_number_of[SLOTS];
  int unsigned last_read_q[NUM_PC];
  int unsigned last_write_q[NUM_PC];
  int unsigned lines_open_q;
  logic [NUM_PC-1:0] ins_in_order;
  int unsigned retired_now;
  int unsigned lines_buffered;

  always_comb begin
    retired_now = 0;
    for (int unsigned k = 0; k < RETIRE_PORTS; k++) retired_now += 32'(retire_valid[k]);
    lines_buffered = 32'(wline_count) + 32'(done_retire_q);
    for (int unsigned p = 0; p < NUM_PC; p++) begin
      lines_buffered += 32'(write_count[p]) + 32'(out_write[p]);
    end
    for (int unsigned p = 0; p < NUM_PC; p++) begin
      if (out_write[p]) ins_in_order[p] = write_number_of[ins_req_o[p].wdb_idx] > last_write_q[p];
      else ins_in_order[p] = read_number_of[ins_req_o[p].rob_idx] > last_read_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_number_q  <= 1;
      write_number_q <= 1;
      last_read_q    <= '{default: 0};
      last_write_q   <= '{default: 0};
      lines_open_q   <= 0;
    end else begin
      if (read_push != '0) begin
        read_number_of[rob_alloc_idx_i] <= read_number_q;
        read_number_q <= read_number_q + 1;
      end
      if (done_valid && !done_drop && !done_empty) begin
        write_number_of[done_req.wdb_idx] <= write_number_q;
        write_number_q <= write_number_q + 1;
      end
      for (int unsigned p = 0; p < NUM_PC; p++) begin
        if (ins_fire[p] && out_write[p]) last_write_q[p] <= write_number_of[ins_req_o[p].wdb_idx];
        if (ins_fire[p] && out_read[p]) last_read_q[p] <= read_number_of[ins_req_o[p].rob_idx];
      end
      lines_open_q <= lines_open_q + 32'(aw_split_fire) - retired_now;
    end
  end

  for (genvar p = 0; p < NUM_PC; p++) begin : g_order
    `BHM_ASSERT(InsertInSplitOrder, ins_fire[p] |-> ins_in_order[p])
  end

  `BHM_ASSERT(NoLineLostOrDoubled, lines_open_q == lines_buffered)
`endif

  // handshakes
  for (genvar p = 0; p < NUM_PC; p++) begin : g_lane
    `BHM_ASSERT(InsValidHeld, ins_valid_o[p] && !ins_ready_i[p] |=> ins_valid_o[p])
    `BHM_ASSERT(InsReqStable, ins_valid_o[p] && !ins_ready_i[p] |=> $stable(ins_req_o[p]))
    `BHM_ASSERT(InsWriteNoRobIndex,
                ins_valid_o[p] && ins_req_o[p].write |-> ins_req_o[p].rob_idx == '0)
    `BHM_ASSERT(DoneHasRoom, write_push[p] |-> !write_full[p])
    `BHM_COVER(OtherChannelHeld, ins_valid_o[p] && !ins_ready_i[p] && ins_fire[1-p])
    `BHM_COVER(HeldChannelFull, read_full[p] && write_full[p] && !ins_ready_i[p])
  end

  `BHM_ASSERT(RobAllocHeld, rob_alloc_valid_o && !rob_alloc_ready_i |=> rob_alloc_valid_o)
  `BHM_ASSERT(RobAllocStable, rob_alloc_valid_o && !rob_alloc_ready_i |=> $stable
                              ({rob_alloc_id_o, rob_alloc_beats_o, rob_alloc_last_o,
                                rob_alloc_decerr_o}))
  `BHM_ASSERT_KNOWN(ReadyKnown, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o})
  `BHM_ASSERT_KNOWN(InsValidKnown, ins_valid_o)
  `BHM_ASSERT_KNOWN(RobAllocValidKnown, rob_alloc_valid_o)
  `BHM_ASSERT(ReadyLowInReset, !rst_ni |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o,
              clk_i, 1'b1)
  `BHM_COVER(ReadWhileWriteWaits,
             rob_alloc_valid_o && rob_alloc_ready_i && !wline_empty && !s_axi_wvalid_i)
  `BHM_COVER(WriteWhileReadWaits,
             |retire_valid[NUM_PC-1:0] && rob_alloc_valid_o && !rob_alloc_ready_i)
  `BHM_COVER(EmptyLineRetired, done_valid && done_empty)
  `BHM_ASSERT(AwFifoHoldsOpenBursts, b_room && rst_ni |-> aw_split_ready)
  `BHM_ASSERT(WaitCoversLineFifo,
              wait_lines_q + (aw_fire_q ? WAIT_W'(aw_lines) : '0) >= WAIT_W'(wline_count))
  `BHM_ASSERT(WaitClearWhenIdle, !aw_line_valid && wline_empty && !aw_fire_q |-> wait_lines_q == '0)
  `BHM_ASSERT(WaitFullFollowsCount, wait_full_q == (wait_lines_q >= WAIT_W'(WAIT_LIMIT)))
  `BHM_COVER(AwStoppedByWait, s_axi_awvalid_i && b_room && wait_full_q && w_stopped)
  `BHM_COVER(AwAheadOfStoppedW, s_axi_awvalid_i && s_axi_awready_o && w_stopped)
  `BHM_COVER(BothChannelsInsert, &ins_fire)

endmodule
