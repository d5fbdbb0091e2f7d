module bhm_apb_bfm
  import bhm_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic [APB_ADDR_W-1:0] paddr_o,
    output logic [           2:0] pprot_o,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [          31:0] pwdata_o,
    output logic [           3:0] pstrb_o,
    input  logic                  pready_i,
    input  logic [          31:0] prdata_i,
    input  logic                  pslverr_i
);

  localparam int unsigned TIMEOUT = 1000;

  // one transfer, setup then access until pready; now starts the setup phase at this edge
  task automatic transfer(input logic [APB_ADDR_W-1:0] addr, input bit write,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output bit slverr, input bit now = 1'b0);
    int unsigned waited;
    if (!now) @(posedge clk_i);
    paddr_o   <= addr;
    pwrite_o  <= write;
    pwdata_o  <= write ? wdata : 32'($urandom());
    pstrb_o   <= write ? strb : 4'h0;
    pprot_o   <= 3'($urandom());
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!pready_i && waited < TIMEOUT && rst_ni);
    if (!pready_i) $error("apb: no pready within %0d cycles at %h", TIMEOUT, addr);
    rdata  = prdata_i;
    slverr = pslverr_i;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
  endtask

  // one transfer that a reset can cut short; the select is dropped at the first edge in reset
  task automatic transfer_until_reset(
      input logic [APB_ADDR_W-1:0] addr, input bit write, input logic [31:0] wdata,
      input logic [3:0] strb, output logic [31:0] rdata, output bit slverr, output bit aborted);
    @(posedge clk_i);
    paddr_o   <= addr;
    pwrite_o  <= write;
    pwdata_o  <= write ? wdata : 32'($urandom());
    pstrb_o   <= write ? strb : 4'h0;
    pprot_o   <= 3'($urandom());
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    @(posedge clk_i);
    aborted = !rst_ni;
    penable_o <= !aborted;
    while (!aborted) begin
      @(posedge clk_i);
      aborted = !rst_ni;
      if (pready_i) break;
    end
    rdata  = prdata_i;
    slverr = pslverr_i;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       output bit slverr, input logic [3:0] strb = 4'hf);
    logic [31:0] ignored;
    transfer(addr, 1'b1, data, strb, ignored, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                      output bit slverr, input bit now = 1'b0);
    transfer(addr, 1'b0, 32'h0, 4'h0, data, slverr, now);
  endtask

  initial begin
    paddr_o   = '0;
    pprot_o   = '0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
  end

endmodule
