module tb_ram_shape #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic        clk_i,
    input int unsigned cycles_i
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] wr_mask;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  bhm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // reference array, every word written whole before the random phase
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_valid = 1'b0;
  int unsigned error_count = 0;
  int unsigned read_count = 0;
  int unsigned cycle = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned b = 0; b < WIDTH; b++) value[b] = 1'($urandom_range(1));
    return value;
  endfunction

  initial begin
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wr_mask = '0;
  end

  always @(posedge clk_i) begin
    // registered read data, held while rd_en is low
    if (expected_valid) begin
      read_count++;
      if (rd_data !== expected) begin
        error_count++;
        $error("%m: read data mismatch at cycle %0d", cycle);
      end
    end
    if (rd_en) begin
      expected = model[rd_addr];
      expected_valid = 1'b1;
    end
    if (wr_en) model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    cycle++;

    // fill every word, then random masked writes and reads at distinct addresses
    if (cycle <= DEPTH) begin
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(cycle - 1);
      wr_data <= random_word();
      wr_mask <= '1;
      rd_en   <= 1'b0;
    end else if (cycle < cycles_i) begin
      logic [ADDR_W-1:0] write_addr;
      logic [ADDR_W-1:0] read_addr;
      write_addr = ADDR_W'($urandom_range(DEPTH - 1));
      read_addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wr_en   <= ($urandom_range(1) == 1);
      wr_addr <= write_addr;
      wr_data <= random_word();
      wr_mask <= random_word();
      rd_en   <= ($urandom_range(2) != 0) && (read_addr != write_addr);
      rd_addr <= read_addr;
    end else begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end
  end

endmodule
