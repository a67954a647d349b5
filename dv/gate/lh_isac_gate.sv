// The synthesized netlist under the name and parameters of lh_isac
module lh_isac
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Receive streams
    input  logic [ NUM_CH-1:0]       i_rx_tvalid,
    input  logic [ NUM_CH-1:0][63:0] i_rx_tdata,
    output logic [ NUM_CH-1:0]       o_rx_tready,
    input  logic                     i_tx_marker,
    input  logic [STAMP_W-1:0]       i_time,

    // Reference stream
    input  logic        i_ref_tvalid,
    output logic        o_ref_tready,
    input  logic [31:0] i_ref_tdata,
    input  logic        i_ref_tlast,
    input  logic        i_ref_tuser,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // make synth builds the default configuration only
  initial begin
    if (!CFAR_EN || !MAP_EXPORT_EN)
      $fatal(1, "the netlist is the default build, CFAR_EN = 1 and MAP_EXPORT_EN = 1");
  end

  lh_isac_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_rx_tvalid  (i_rx_tvalid),
      .i_rx_tdata   (i_rx_tdata),
      .o_rx_tready  (o_rx_tready),
      .i_tx_marker  (i_tx_marker),
      .i_time       (i_time),
      .i_ref_tvalid (i_ref_tvalid),
      .o_ref_tready (o_ref_tready),
      .i_ref_tdata  (i_ref_tdata),
      .i_ref_tlast  (i_ref_tlast),
      .i_ref_tuser  (i_ref_tuser),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq        (o_irq)
  );

endmodule
