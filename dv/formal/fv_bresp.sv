`include "bhm_assert.svh"

module fv_bresp
  import bhm_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned PORTS     = 3,
    parameter  int unsigned PENDING_W = 2,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           alloc_valid_i,
    input logic [AXI_ID_W-1:0]            alloc_id_i,
    input logic                           split_valid_i,
    input logic                           split_last_i,
    input logic                           split_drop_i,
    input logic [   PORTS-1:0]            retire_valid_i,
    input logic [   PORTS-1:0][PTR_W-1:0] retire_tag_i,
    input logic                           b_ready_i
);

  logic alloc_room_o;
  logic [PTR_W-1:0] split_tag_o;
  logic [AXI_ID_W-1:0] b_id_o;
  logic [1:0] b_resp_o;
  logic b_valid_o;
  logic started_q = 1'b0;

  // bursts opened whose last line has not been split, and lines of each tag
  // between the split and their retirement
  logic [COUNT_W-1:0] unsplit_q;
  logic [DEPTH-1:0][PENDING_W-1:0] lines_q;
  logic [DEPTH-1:0][PENDING_W-1:0] retiring;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    for (int unsigned t = 0; t < DEPTH; t++) begin
      retiring[t] = '0;
      for (int unsigned k = 0; k < PORTS; k++) begin
        retiring[t] += PENDING_W'(retire_valid_i[k] && retire_tag_i[k] == PTR_W'(t));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsplit_q <= '0;
      lines_q   <= '0;
    end else begin
      unsplit_q <= unsplit_q + COUNT_W'(alloc_valid_i) - COUNT_W'(split_valid_i && split_last_i);
      for (int unsigned t = 0; t < DEPTH; t++) begin
        lines_q[t] <= lines_q[t] + PENDING_W'(split_valid_i && split_tag_o == PTR_W'(t))
            - retiring[t];
      end
    end
  end

  // A burst opens only with room, its lines are split after it has opened,
  // and a line retires once, in any order, after its split. The lines of
  // one entry stay below the counter's range. Four IDs are enough for bursts
  // of one ID and of others to meet in a table of DEPTH entries.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!alloc_valid_i || alloc_room_o);
    assume (!split_valid_i || unsplit_q != '0);
    assume (!split_valid_i || lines_q[split_tag_o] != '1);
    for (int unsigned t = 0; t < DEPTH; t++) assume (retiring[t] <= lines_q[t]);
    assume (alloc_id_i[AXI_ID_W-1:2] == '0);
  end

  // The table agrees with the checker's model of it. These properties are
  // proven with the checker's and close the induction.
  logic [DEPTH-1:0][PTR_W-1:0] wait_tag;
  logic [DEPTH-1:0] waiting;

  always_comb begin
    waiting = '0;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      wait_tag[k] = u_bresp.order_q[u_check.wait_head_q+PTR_W'(k)];
      if (COUNT_W'(k) < u_check.wait_count_q) waiting[wait_tag[k]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // split order
      assert (unsplit_q == u_bresp.unsplit_count_q);
      assert (u_bresp.unsplit_count_q == u_check.wait_count_q + COUNT_W'(u_check.in_burst_q));
      assert (u_bresp.order_write_q == u_bresp.order_read_q + PTR_W'(u_bresp.unsplit_count_q));
      assert (u_bresp.order_read_q + PTR_W'(u_check.in_burst_q) == u_check.wait_head_q);
      assert (!u_check.in_burst_q || u_bresp.order_q[u_bresp.order_read_q] == u_check.burst_tag_q);
      assert (!u_check.in_burst_q || u_check.open_q[u_check.burst_tag_q]);
      assert (!u_check.in_burst_q || !u_check.last_q[u_check.burst_tag_q]);
      assert ($countones(u_bresp.open_q) == $countones(u_check.open_q) + 32'(u_check.wait_count_q));

      // waiting bursts
      for (int unsigned k = 0; k < DEPTH; k++) begin
        if (COUNT_W'(k) < u_check.wait_count_q) begin
          assert (!u_check.open_q[wait_tag[k]]);
          assert (!u_bresp.split_done_q[wait_tag[k]]);
          assert (u_bresp.pending_q[wait_tag[k]] == '0);
          assert (!u_bresp.error_q[wait_tag[k]]);
          assert (u_bresp.id_q[wait_tag[k]] == u_check.wait_id_q[u_check.wait_head_q+PTR_W'(k)]);
          assert ($countones(
              u_bresp.older_q[wait_tag[k]]
          ) == 32'(u_check.wait_ahead_q[u_check.wait_head_q+PTR_W'(k)]));
          for (int unsigned m = 0; m < DEPTH; m++) begin
            if (COUNT_W'(m) < u_check.wait_count_q && k != m) assert (wait_tag[k] != wait_tag[m]);
          end
        end
      end

      // entries
      for (int unsigned t = 0; t < DEPTH; t++) begin
        assert (u_bresp.open_q[t] == (u_check.open_q[t] || waiting[t]));
        assert (u_bresp.open_q[t] || (u_bresp.pending_q[t] == '0 && !u_bresp.split_done_q[t]));
        assert (u_bresp.done_q[t] == (u_check.open_q[t] && u_check.complete[t]));
        assert (u_check.lines_q[t] == lines_q[t]);
        assert (u_check.open_q[t] || lines_q[t] == '0);
        if (u_check.open_q[t]) begin
          assert (u_bresp.id_q[t] == u_check.id_q[t]);
          assert (u_bresp.pending_q[t] == u_check.lines_q[t]);
          assert (u_bresp.split_done_q[t] == u_check.last_q[t]);
          assert (u_bresp.error_q[t] == u_check.dropped_q[t]);
          assert (32'(u_check.ahead_q[t]) == $countones(u_bresp.older_q[t]));
          if (!(u_check.in_burst_q && u_check.burst_tag_q == PTR_W'(t))) assert (u_check.last_q[t]);
        end
      end

      // older entries of the same ID, in one order
      for (int unsigned t = 0; t < DEPTH; t++) begin
        assert ((u_bresp.older_q[t] & ~u_bresp.open_q) == '0);
        assert (!u_bresp.older_q[t][t]);
        for (int unsigned j = 0; j < DEPTH; j++) begin
          assert (!u_bresp.older_q[t][j] || !u_bresp.older_q[j][t]);
          assert (!u_bresp.older_q[t][j] || u_bresp.id_q[j] == u_bresp.id_q[t]);
          if (u_bresp.open_q[t] && u_bresp.open_q[j] && t != j &&
              u_bresp.id_q[t] == u_bresp.id_q[j]) begin
            assert (u_bresp.older_q[t][j] || u_bresp.older_q[j][t]);
          end
        end
      end

      // response register
      if (u_bresp.b_valid_q) begin
        assert (u_check.open_q[u_bresp.b_tag_q]);
        assert (u_bresp.done_q[u_bresp.b_tag_q]);
        assert (u_bresp.older_q[u_bresp.b_tag_q] == '0);
        assert (u_bresp.b_id_q == u_bresp.id_q[u_bresp.b_tag_q]);
        assert (u_bresp.b_resp_q ==
                (u_bresp.error_q[u_bresp.b_tag_q] ? AXI_RESP_DECERR : AXI_RESP_OKAY));
      end
    end
  end

  bhm_bresp #(
      .DEPTH    (DEPTH),
      .PORTS    (PORTS),
      .PENDING_W(PENDING_W)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_room_o  (alloc_room_o),
      .split_valid_i (split_valid_i),
      .split_last_i  (split_last_i),
      .split_drop_i  (split_drop_i),
      .split_tag_o   (split_tag_o),
      .retire_valid_i(retire_valid_i),
      .retire_tag_i  (retire_tag_i),
      .b_id_o        (b_id_o),
      .b_resp_o      (b_resp_o),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i)
  );

  bhm_bresp_check #(
      .DEPTH    (DEPTH),
      .PORTS    (PORTS),
      .PENDING_W(PENDING_W)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_room_o  (alloc_room_o),
      .split_valid_i (split_valid_i),
      .split_last_i  (split_last_i),
      .split_drop_i  (split_drop_i),
      .split_tag_o   (split_tag_o),
      .retire_valid_i(retire_valid_i),
      .retire_tag_i  (retire_tag_i),
      .b_id_o        (b_id_o),
      .b_resp_o      (b_resp_o),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i)
  );

endmodule
