`include "bhm_assert.svh"

module bhm_top
  import bhm_pkg::*;
#(
    parameter int unsigned NUM_BANKS   = 16,
    parameter int unsigned ROW_BITS    = 14,
    parameter int unsigned QUEUE_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 write address
    input  logic [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           7:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_awlock_i,
    input  logic [           3:0] s_axi_awcache_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic [           3:0] s_axi_awqos_i,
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
    input  logic [           3:0] s_axi_arcache_i,
    input  logic [           2:0] s_axi_arprot_i,
    input  logic [           3:0] s_axi_arqos_i,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,

    // AXI4 read data, ruser carries the poison flag
    output logic [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,
    output logic                  s_axi_ruser_o,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,

    // APB4 registers
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [           2:0] apb_pprot_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [          31:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    output logic                  apb_pready_o,
    output logic [          31:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // PHY command interface, one lane per pseudo channel
    output row_cmd_t [NUM_PC-1:0]                  phy_row_cmd_o,
    output col_cmd_t [NUM_PC-1:0]                  phy_col_cmd_o,
    output logic     [NUM_PC-1:0][    BURST_W-1:0] phy_wdata_o,
    output logic     [NUM_PC-1:0][BURST_BYTES-1:0] phy_wben_o,
    input  logic     [NUM_PC-1:0][    BURST_W-1:0] phy_rdata_i,
    input  logic     [NUM_PC-1:0]                  phy_rvalid_i,
    input  logic     [NUM_PC-1:0]                  phy_par_err_i,
    output logic     [NUM_PC-1:0]                  phy_par_clear_o,
    input  logic                                   phy_init_done_i,

    // PHY and controller update handshakes
    input  logic phy_upd_req_i,
    output logic phy_upd_ack_o,
    output logic ctl_upd_req_o,
    input  logic ctl_upd_ack_i,

    // base die sideband and refresh busy, per pseudo channel
    input logic [NUM_PC-1:0][3:0] sb_data_i,
    input logic [NUM_PC-1:0]      sb_strobe_i,
    input logic [NUM_PC-1:0]      dev_busy_i,

    // asynchronous temperature rate code: 0 1X, 1 2X, 2 and 3 4X
    input logic [1:0] temp_rate_i,

    output logic irq_o
);

  `BHM_ASSERT_INIT(DefaultSizes, NUM_BANKS == 16 && ROW_BITS == 14 && QUEUE_DEPTH == 64)

  bhm_top_netlist u_netlist (.*);

endmodule
