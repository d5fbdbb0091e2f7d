module bhm_axi_bfm
  import bhm_pkg::*;
  import bhm_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic [  AXI_ID_W-1:0] awid_o,
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o,
    output logic [           2:0] awsize_o,
    output logic [           1:0] awburst_o,
    output logic                  awlock_o,
    output logic [           3:0] awcache_o,
    output logic [           2:0] awprot_o,
    output logic [           3:0] awqos_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,

    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,

    input  logic [AXI_ID_W-1:0] bid_i,
    input  logic [         1:0] bresp_i,
    input  logic                bvalid_i,
    output logic                bready_o,

    output logic [  AXI_ID_W-1:0] arid_o,
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [           7:0] arlen_o,
    output logic [           2:0] arsize_o,
    output logic [           1:0] arburst_o,
    output logic                  arlock_o,
    output logic [           3:0] arcache_o,
    output logic [           2:0] arprot_o,
    output logic [           3:0] arqos_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,

    input  logic [  AXI_ID_W-1:0] rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [           1:0] rresp_i,
    input  logic                  rlast_i,
    input  logic                  ruser_i,
    input  logic                  rvalid_i,
    output logic                  rready_o
);

  axi_cmd_t    aw_queue            [$];
  axi_wbeat_t  w_queue             [$];
  axi_cmd_t    ar_queue            [$];

  // percent of cycles with no new valid, and with ready held low
  int unsigned aw_gap = 0;
  int unsigned w_gap = 0;
  int unsigned ar_gap = 0;
  int unsigned r_stall = 0;
  int unsigned b_stall = 0;
  bit          hold_r = 1'b0;

  longint      aw_sent;
  longint      w_sent;
  longint      ar_sent;
  longint      b_seen;
  longint      r_last_seen;

  // W offers no new beat while hold_w is set. With w_lead at zero or above, a W beat waits until
  // AW has taken w_lead beats past it, and AW waits while it has offered more than w_lead beats
  // past W. W gives its lead up once AW has taken every burst pushed, once w_lead_open bursts are
  // open, or once AW has been refused for w_lead_patience cycles (zero never), so that a legal
  // stop of AW cannot hang the master.
  bit          hold_w = 1'b0;
  int          w_lead = -1;
  int unsigned w_lead_open = 16;
  int unsigned w_lead_patience = 0;
  longint      aw_beats;
  longint      aw_beats_pushed = 0;
  longint      aw_beats_offered;
  longint      w_offered;
  longint      aw_refused;

  function automatic void set_gaps(int unsigned aw, int unsigned w, int unsigned ar, int unsigned r,
                                   int unsigned b);
    aw_gap  = aw;
    w_gap   = w;
    ar_gap  = ar;
    r_stall = r;
    b_stall = b;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void push_aw(axi_cmd_t cmd);
    aw_queue.push_back(cmd);
    aw_beats_pushed += longint'(cmd.len) + 1;
  endfunction

  function automatic void push_w(axi_wbeat_t beat);
    w_queue.push_back(beat);
  endfunction

  function automatic void push_ar(axi_cmd_t cmd);
    ar_queue.push_back(cmd);
  endfunction

  // write burst with the given data; strobes are the lanes of each beat masked by strb_mask
  function automatic void write_burst(axi_cmd_t cmd, logic [AXI_DATA_W-1:0] data[$],
                                      logic [AXI_STRB_W-1:0] strb_mask[$]);
    axi_wbeat_t beat;
    push_aw(cmd);
    for (int unsigned n = 0; n <= cmd.len; n++) begin
      beat.data = data[n];
      beat.strb = beat_lanes(cmd, n) & strb_mask[n];
      beat.last = (n == cmd.len);
      push_w(beat);
    end
  endfunction

  // write burst with random data, and random strobes when partial is set
  function automatic void write_random(axi_cmd_t cmd, bit partial);
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    for (int unsigned n = 0; n <= cmd.len; n++) begin
      data.push_back(random_data());
      strb.push_back(partial ? {$urandom(), $urandom()} : '1);
    end
    write_burst(cmd, data, strb);
  endfunction

  function automatic int unsigned pending();
    return aw_queue.size() + w_queue.size() + ar_queue.size() + (awvalid_o ? 1 : 0) +
        (wvalid_o ? 1 : 0) + (arvalid_o ? 1 : 0);
  endfunction

  function automatic bit aw_lead_allows();
    return w_lead < 0 || aw_beats_offered - w_offered <= longint'(w_lead);
  endfunction

  function automatic bit w_lead_allows();
    longint taken;
    if (w_lead < 0) return 1'b1;
    taken = aw_beats + ((awvalid_o && awready_i) ? longint'(awlen_o) + 1 : 0);
    if (taken >= w_offered + 1 + longint'(w_lead)) return 1'b1;
    if (taken >= aw_beats_pushed) return 1'b1;
    if (aw_sent - b_seen >= longint'(w_lead_open)) return 1'b1;
    return w_lead_patience != 0 && aw_refused >= longint'(w_lead_patience);
  endfunction

  function automatic longint writes_open();
    return aw_sent - b_seen;
  endfunction

  function automatic longint reads_open();
    return ar_sent - r_last_seen;
  endfunction

  // the master drops its requests at reset and starts again from empty queues
  always @(negedge rst_ni) begin
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    aw_beats_pushed = 0;
  end

  // write address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_o        <= 1'b0;
      aw_sent          <= 0;
      aw_beats         <= 0;
      aw_beats_offered <= 0;
      aw_refused       <= 0;
    end else begin
      if (awvalid_o && awready_i) begin
        aw_sent  <= aw_sent + 1;
        aw_beats <= aw_beats + longint'(awlen_o) + 1;
      end
      aw_refused <= (awvalid_o && !awready_i) ? aw_refused + 1 : 0;
      if (!awvalid_o || awready_i) begin
        awvalid_o <= 1'b0;
        if (aw_queue.size() > 0 && !chance(aw_gap) && aw_lead_allows()) begin
          axi_cmd_t cmd;
          cmd = aw_queue.pop_front();
          aw_beats_offered <= aw_beats_offered + longint'(cmd.len) + 1;
          awid_o    <= cmd.id;
          awaddr_o  <= cmd.addr;
          awlen_o   <= cmd.len;
          awsize_o  <= cmd.size;
          awburst_o <= cmd.burst;
          awlock_o  <= cmd.lock;
          awcache_o <= 4'($urandom());
          awprot_o  <= 3'($urandom());
          awqos_o   <= 4'($urandom());
          awvalid_o <= 1'b1;
        end
      end
    end
  end

  // write data
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_o  <= 1'b0;
      w_sent    <= 0;
      w_offered <= 0;
    end else begin
      if (wvalid_o && wready_i) w_sent <= w_sent + 1;
      if (!wvalid_o || wready_i) begin
        wvalid_o <= 1'b0;
        if (w_queue.size() > 0 && !chance(w_gap) && !hold_w && w_lead_allows()) begin
          axi_wbeat_t beat;
          beat = w_queue.pop_front();
          w_offered <= w_offered + 1;
          wdata_o   <= beat.data;
          wstrb_o   <= beat.strb;
          wlast_o   <= beat.last;
          wvalid_o  <= 1'b1;
        end
      end
    end
  end

  // read address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_o <= 1'b0;
      ar_sent   <= 0;
    end else begin
      if (arvalid_o && arready_i) ar_sent <= ar_sent + 1;
      if (!arvalid_o || arready_i) begin
        arvalid_o <= 1'b0;
        if (ar_queue.size() > 0 && !chance(ar_gap)) begin
          axi_cmd_t cmd;
          cmd = ar_queue.pop_front();
          arid_o    <= cmd.id;
          araddr_o  <= cmd.addr;
          arlen_o   <= cmd.len;
          arsize_o  <= cmd.size;
          arburst_o <= cmd.burst;
          arlock_o  <= cmd.lock;
          arcache_o <= 4'($urandom());
          arprot_o  <= 3'($urandom());
          arqos_o   <= 4'($urandom());
          arvalid_o <= 1'b1;
        end
      end
    end
  end

  // response backpressure
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_o <= 1'b0;
      bready_o <= 1'b0;
      b_seen <= 0;
      r_last_seen <= 0;
    end else begin
      if (bvalid_i && bready_o) b_seen <= b_seen + 1;
      if (rvalid_i && rready_o && rlast_i) r_last_seen <= r_last_seen + 1;
      rready_o <= !hold_r && !chance(r_stall);
      bready_o <= !chance(b_stall);
    end
  end

  initial begin
    {awid_o, awaddr_o, awlen_o, awsize_o, awburst_o, awlock_o, awcache_o, awprot_o, awqos_o} = '0;
    {arid_o, araddr_o, arlen_o, arsize_o, arburst_o, arlock_o, arcache_o, arprot_o, arqos_o} = '0;
    {wdata_o, wstrb_o, wlast_o} = '0;
  end

endmodule
