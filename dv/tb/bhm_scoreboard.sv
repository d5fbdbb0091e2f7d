module bhm_scoreboard
  import bhm_pkg::*;
  import bhm_tb_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned ROW_BITS  = 14
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cfg_map_t cfg_map_i,

    input logic [  AXI_ID_W-1:0] awid_i,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic [           2:0] awsize_i,
    input logic [           1:0] awburst_i,
    input logic                  awlock_i,
    input logic                  awvalid_i,
    input logic                  awready_i,

    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic [AXI_STRB_W-1:0] wstrb_i,
    input logic                  wlast_i,
    input logic                  wvalid_i,
    input logic                  wready_i,

    input logic [AXI_ID_W-1:0] bid_i,
    input logic [         1:0] bresp_i,
    input logic                bvalid_i,
    input logic                bready_i,

    input logic [  AXI_ID_W-1:0] arid_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,
    input logic [           7:0] arlen_i,
    input logic [           2:0] arsize_i,
    input logic [           1:0] arburst_i,
    input logic                  arlock_i,
    input logic                  arvalid_i,
    input logic                  arready_i,

    input logic [  AXI_ID_W-1:0] rid_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  ruser_i,
    input logic                  rvalid_i,
    input logic                  rready_i
);

  localparam int unsigned MAX_REPORTS = 20;

  typedef struct {
    axi_cmd_t              cmd;
    longint                t_aw;
    int unsigned           beat;
    logic [LINE_W-1:0]     seg_data;
    logic [LINE_BYTES-1:0] seg_mask;
    bit                    dropped;
    longint unsigned       keys[$];
    longint unsigned       seqs[$];
  } write_t;

  typedef struct {
    axi_cmd_t              cmd;
    longint unsigned       tag;
    longint                t_ar;
    int unsigned           beat;
    longint                t_seg;
    logic [LINE_W-1:0]     seg_data[$];
    logic [LINE_BYTES-1:0] seg_lanes[$];
    bit                    seg_slverr;
  } read_t;

  bhm_mem_model #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_BITS (ROW_BITS)
  ) u_mem ();

  longint          cycle;
  write_t          wait_data            [$];
  write_t          wait_resp            [$];
  axi_wbeat_t      early_beats          [$];
  read_t           reads                [logic              [AXI_ID_W-1:0]][$];
  longint          ar_times             [longint unsigned];
  longint unsigned next_tag;

  int              errors;
  longint          reads_done;
  longint          writes_done;
  longint          lines_read;
  longint          lines_written;
  longint          decerr_lines;
  longint          poison_unknown;
  longint          poison_predicted;

  // set by a test that corrupts data on purpose, so a report is not a failure of the run
  bit              expect_errors = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (expect_errors) $display("scoreboard: expected report: %s", msg);
    else if (errors <= MAX_REPORTS) $error("scoreboard: %s", msg);
  endfunction

  function automatic longint oldest_ar();
    longint unsigned tag;
    if (ar_times.first(tag)) return ar_times[tag];
    return cycle;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count;
    count = wait_data.size() + wait_resp.size();
    foreach (reads[id]) count += reads[id].size();
    return count;
  endfunction

  function automatic int unsigned reads_outstanding();
    int unsigned count;
    count = 0;
    foreach (reads[id]) count += reads[id].size();
    return count;
  endfunction

  // write data, which may arrive before its AW
  function automatic void take_write_beat(axi_wbeat_t beat);
    write_t wr;
    line_kind_e kind;
    longint unsigned key;
    logic [AXI_STRB_W-1:0] lanes;
    wr = wait_data[0];
    lanes = beat_lanes(wr.cmd, wr.beat);
    if ((beat.strb & ~lanes) != '0) begin
      fail($sformatf(
           "id %h beat %0d strobe %h outside lanes %h", wr.cmd.id, wr.beat, beat.strb, lanes));
    end
    if (beat.last != (wr.beat == wr.cmd.len)) begin
      fail($sformatf(
           "id %h beat %0d of %0d has wlast %0b", wr.cmd.id, wr.beat, wr.cmd.len + 1, beat.last));
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (beat.strb[b]) wr.seg_data[b*8+:8] = beat.data[b*8+:8];
    end
    wr.seg_mask |= beat.strb;
    if (segment_ends(wr.cmd, wr.beat)) begin
      kind = u_mem.decode(cfg_map_i, line_of(beat_addr(wr.cmd, wr.beat)), key);
      if (kind != LINE_OK) begin
        wr.dropped = 1'b1;
      end else begin
        wr.keys.push_back(key);
        wr.seqs.push_back(u_mem.add_write(key, wr.seg_mask, wr.seg_data, cycle));
        lines_written++;
      end
      wr.seg_mask = '0;
    end
    wr.beat++;
    if (wr.beat > wr.cmd.len) begin
      void'(wait_data.pop_front());
      wait_resp.push_back(wr);
    end else begin
      wait_data[0] = wr;
    end
  endfunction

  // B follows AW order per ID, so it answers the oldest complete write of its ID. W data
  // follows AW order, so no older write of that ID can still wait for its data.
  function automatic void take_response(logic [AXI_ID_W-1:0] id, logic [1:0] resp);
    write_t wr;
    logic [1:0] expected;
    int index;
    index = -1;
    foreach (wait_resp[i]) begin
      if (index < 0 && wait_resp[i].cmd.id == id) index = i;
    end
    if (index < 0) begin
      fail($sformatf(
           "B id %h with no write of its ID whose data is complete (%0d complete, %0d waiting for W)",
           id,
           wait_resp.size(),
           wait_data.size()
           ));
      return;
    end
    wr = wait_resp[index];
    wait_resp.delete(index);
    expected = wr.dropped ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    if (resp != expected) begin
      fail($sformatf("B id %h addr %h resp %0d expected %0d", id, wr.cmd.addr, resp, expected));
    end
    foreach (wr.keys[i]) begin
      u_mem.set_response(wr.keys[i], wr.seqs[i], cycle);
      u_mem.fold(wr.keys[i], oldest_ar());
    end
    writes_done++;
  endfunction

  function automatic void check_segment(ref read_t rd, input logic [AXI_ADDR_W-1:0] addr);
    line_kind_e kind;
    longint unsigned key;
    bit fully_known;
    bit predicted_ue;
    string detail;
    kind = u_mem.decode(cfg_map_i, line_of(addr), key);
    if (kind != LINE_OK) begin
      decerr_lines++;
      return;
    end
    lines_read++;
    u_mem.fold(key, oldest_ar());
    if (!u_mem.check_read(
            key,
            rd.seg_data,
            rd.seg_lanes,
            rd.seg_slverr,
            rd.t_ar,
            rd.t_seg,
            fully_known,
            predicted_ue,
            detail
        )) begin
      fail($sformatf(
           "R id %h addr %h line %h (AR at %0d) %s:%s",
           rd.cmd.id,
           rd.cmd.addr,
           line_of(
               addr
           ),
           rd.t_ar,
           rd.seg_slverr ? "response" : "data or response",
           detail
           ));
    end else if (rd.seg_slverr) begin
      if (predicted_ue) poison_predicted++;
      else poison_unknown++;
    end
  endfunction

  // id whose line is part way through on R, because IDs interleave only between lines
  bit                  open_line;
  logic [AXI_ID_W-1:0] open_line_id;

  function automatic void take_read_beat();
    read_t rd;
    logic [AXI_ADDR_W-1:0] addr;
    longint unsigned key;
    line_kind_e kind;
    if (open_line && rid_i != open_line_id) begin
      fail($sformatf("R id %h interleaved inside a line of id %h", rid_i, open_line_id));
    end
    if (!reads.exists(rid_i) || reads[rid_i].size() == 0) begin
      fail($sformatf("R id %h with no outstanding read", rid_i));
      return;
    end
    rd   = reads[rid_i][0];
    addr = beat_addr(rd.cmd, rd.beat);
    kind = u_mem.decode(cfg_map_i, line_of(addr), key);
    if (rlast_i != (rd.beat == rd.cmd.len)) begin
      fail($sformatf(
           "R id %h addr %h beat %0d of %0d has rlast %0b",
           rid_i,
           rd.cmd.addr,
           rd.beat,
           rd.cmd.len + 1,
           rlast_i
           ));
    end
    if (kind != LINE_OK) begin
      if (rresp_i != AXI_RESP_DECERR || rdata_i != '0 || ruser_i) begin
        fail($sformatf(
             "R id %h addr %h (%s) resp %0d ruser %0b data zero %0b, expected DECERR and zero",
             rid_i,
             addr,
             kind.name(),
             rresp_i,
             ruser_i,
             rdata_i == '0
             ));
      end
    end else if (rresp_i == AXI_RESP_SLVERR && ruser_i) begin
      if (rd.seg_data.size() != 0 && !rd.seg_slverr) begin
        fail($sformatf("R id %h addr %h: SLVERR after an OKAY beat of the same line", rid_i, addr));
      end
      rd.seg_slverr = 1'b1;
    end else if (rresp_i != AXI_RESP_OKAY || ruser_i) begin
      fail($sformatf(
           "R id %h addr %h resp %0d ruser %0b, expected OKAY, or SLVERR with ruser",
           rid_i,
           addr,
           rresp_i,
           ruser_i
           ));
    end else if (rd.seg_slverr) begin
      fail($sformatf("R id %h addr %h: OKAY after a SLVERR beat of the same line", rid_i, addr));
    end
    if (rd.seg_data.size() == 0) rd.t_seg = cycle;
    rd.seg_data.push_back(rdata_i);
    rd.seg_lanes.push_back(beat_lanes(rd.cmd, rd.beat));
    open_line = !segment_ends(rd.cmd, rd.beat);
    open_line_id = rid_i;
    if (segment_ends(rd.cmd, rd.beat)) begin
      check_segment(rd, addr);
      rd.seg_data.delete();
      rd.seg_lanes.delete();
      rd.seg_slverr = 1'b0;
    end
    rd.beat++;
    if (rd.beat > rd.cmd.len) begin
      void'(reads[rid_i].pop_front());
      ar_times.delete(rd.tag);
      reads_done++;
    end else begin
      reads[rid_i][0] = rd;
    end
  endfunction

  function automatic write_t new_write(axi_cmd_t cmd);
    write_t wr;
    wr.cmd = cmd;
    wr.t_aw = cycle;
    wr.beat = 0;
    wr.seg_data = '0;
    wr.seg_mask = '0;
    wr.dropped = 1'b0;
    return wr;
  endfunction

  function automatic read_t new_read(axi_cmd_t cmd);
    read_t rd;
    rd.cmd = cmd;
    rd.tag = next_tag;
    rd.t_ar = cycle;
    rd.beat = 0;
    rd.t_seg = cycle;
    rd.seg_slverr = 1'b0;
    ar_times[next_tag] = cycle;
    next_tag++;
    return rd;
  endfunction

  function automatic void clear();
    wait_data.delete();
    wait_resp.delete();
    early_beats.delete();
    reads.delete();
    ar_times.delete();
    open_line = 1'b0;
    u_mem.clear();
  endfunction

  // every handshake is taken in the order AW, W, B, AR, R within a cycle
  always @(posedge clk_i or negedge rst_ni) begin
    axi_cmd_t cmd;
    if (!rst_ni) begin
      clear();
    end else begin
      cycle++;
      if (awvalid_i && awready_i) begin
        cmd = '{awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i};
        wait_data.push_back(new_write(cmd));
      end
      if (wvalid_i && wready_i) begin
        early_beats.push_back('{wdata_i, wstrb_i, wlast_i});
      end
      while (wait_data.size() > 0 && early_beats.size() > 0) begin
        take_write_beat(early_beats.pop_front());
      end
      if (bvalid_i && bready_i) begin
        take_response(bid_i, bresp_i);
      end
      if (arvalid_i && arready_i) begin
        cmd = '{arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i};
        reads[arid_i].push_back(new_read(cmd));
      end
      if (rvalid_i && rready_i) begin
        take_read_beat();
      end
    end
  end

  function automatic void report();
    $display(
        "scoreboard: %0d reads, %0d writes, %0d lines read, %0d lines written, %0d DECERR lines, %0d poisoned lines predicted, %0d undefined lines poisoned, %0d errors",
        reads_done, writes_done, lines_read, lines_written, decerr_lines, poison_predicted,
        poison_unknown, errors);
  endfunction

  function automatic void dump();
    $display("scoreboard: %0d writes wait for W, %0d wait for B, %0d W beats wait for AW",
             wait_data.size(), wait_resp.size(), early_beats.size());
    if (wait_data.size() != 0) begin
      $display("  oldest write waiting for W: id %h addr %h len %0d beat %0d", wait_data[0].cmd.id,
               wait_data[0].cmd.addr, wait_data[0].cmd.len, wait_data[0].beat);
    end
    if (wait_resp.size() != 0) begin
      $display("  oldest write waiting for B: id %h addr %h len %0d", wait_resp[0].cmd.id,
               wait_resp[0].cmd.addr, wait_resp[0].cmd.len);
    end
    foreach (reads[id]) begin
      if (reads[id].size() != 0) begin
        $display(
            "  id %h: %0d reads open, oldest addr %h len %0d size %0d burst %0d at beat %0d, AR at %0d",
            id, reads[id].size(), reads[id][0].cmd.addr, reads[id][0].cmd.len,
            reads[id][0].cmd.size, reads[id][0].cmd.burst, reads[id][0].beat, reads[id][0].t_ar);
      end
    end
  endfunction

  // leftover work at the end of a test
  function automatic void final_check();
    if (early_beats.size() != 0) fail($sformatf("%0d W beats without an AW", early_beats.size()));
    if (wait_data.size() != 0)
      fail($sformatf("%0d writes still waiting for W data", wait_data.size()));
    if (wait_resp.size() != 0) fail($sformatf("%0d writes never answered", wait_resp.size()));
    foreach (reads[id]) begin
      if (reads[id].size() != 0) begin
        fail($sformatf(
             "id %h: %0d reads never completed, first at %h",
             id,
             reads[id].size(),
             reads[id][0].cmd.addr
             ));
      end
    end
  endfunction

endmodule
