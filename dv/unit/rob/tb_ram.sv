module tb_ram;

  localparam int unsigned CYCLES = 4000;

  logic clk = 1'b0;
  int unsigned error_count = 0;

  always #1.25 clk = ~clk;

  // one instance per mapping
  tb_ram_shape #(
      .DEPTH(128),
      .WIDTH(512)
  ) u_rf128 (
      .clk_i   (clk),
      .cycles_i(CYCLES)
  );

  tb_ram_shape #(
      .DEPTH(64),
      .WIDTH(576)
  ) u_rf64 (
      .clk_i   (clk),
      .cycles_i(CYCLES)
  );

  tb_ram_shape #(
      .DEPTH(16),
      .WIDTH(40)
  ) u_flops (
      .clk_i   (clk),
      .cycles_i(CYCLES)
  );

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (CYCLES + 10) @(posedge clk);
    error_count = u_rf128.error_count + u_rf64.error_count + u_flops.error_count;
    $display("ram: %0d + %0d + %0d reads checked, %0d errors", u_rf128.read_count,
             u_rf64.read_count, u_flops.read_count, error_count);
    if (error_count != 0) $fatal(1, "FAIL ram");
    $display("PASS ram");
    $finish;
  end

endmodule
