// Reset of the synthesized netlist from an all-X state, for Icarus
`timescale 1ns / 1ps

module tb_gate_reset;

  parameter integer RESET_CHECKED = 4;
  parameter integer IDLE_CHECKED = 32;
  parameter integer APB_WAIT_LIMIT = 16;

  localparam real PERIOD = 3.255;
  localparam integer NUM_READS = 10;

  // Checks each phase must run
  localparam integer OUTPUT_CHECKS = RESET_CHECKED + IDLE_CHECKED;
  localparam integer CONTROL_BITS = 14;

  reg clk;
  reg rst_n;

  wire [3:0] rx_tready;
  wire ref_tready;
  wire axi_awvalid;
  wire [1:0] axi_awid;
  wire [39:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_wvalid;
  wire [127:0] axi_wdata;
  wire [15:0] axi_wstrb;
  wire axi_wlast;
  wire axi_bready;
  wire axi_arvalid;
  wire [1:0] axi_arid;
  wire [39:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_rready;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  reg apb_psel;
  reg apb_penable;
  reg [11:0] apb_paddr;

  // Inputs idle: no stream beat, no marker, memory ready with no response, no APB access
  lh_isac dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_en(1'b0),
      .i_rx_tvalid(4'b0),
      .i_rx_tdata(256'b0),
      .o_rx_tready(rx_tready),
      .i_tx_marker(1'b0),
      .i_time(64'b0),
      .i_ref_tvalid(1'b0),
      .o_ref_tready(ref_tready),
      .i_ref_tdata(32'b0),
      .i_ref_tlast(1'b0),
      .i_ref_tuser(1'b0),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(1'b1),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(1'b1),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .i_axi_bvalid(1'b0),
      .o_axi_bready(axi_bready),
      .i_axi_bid(2'b0),
      .i_axi_bresp(2'b0),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(1'b1),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .i_axi_rvalid(1'b0),
      .o_axi_rready(axi_rready),
      .i_axi_rid(2'b0),
      .i_axi_rdata(128'b0),
      .i_axi_rresp(2'b0),
      .i_axi_rlast(1'b0),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(1'b0),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(32'b0),
      .i_apb_pstrb(4'b0),
      .i_apb_pprot(3'b0),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq)
  );

  // Control outputs, in the order of the names below
  wire [CONTROL_BITS-1:0] control = {
    rx_tready,
    ref_tready,
    axi_awvalid,
    axi_wvalid,
    axi_wlast,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    apb_pslverr,
    irq
  };

  // Expected values, with a mask of the bits the specification defines.
  // In reset no port accepts a transfer. After reset the streams are ready,
  // no burst is issued and no interrupt is pending.
  localparam [CONTROL_BITS-1:0] RESET_VALUE = 14'b0000_0_0_0_0_0_0_0_0_0_0;
  localparam [CONTROL_BITS-1:0] RESET_MASK = 14'b1111_1_1_1_0_1_1_1_1_0_0;
  localparam [CONTROL_BITS-1:0] IDLE_VALUE = 14'b1111_1_0_0_0_0_0_0_0_0_0;
  localparam [CONTROL_BITS-1:0] IDLE_MASK = 14'b1111_1_1_1_0_0_1_0_0_0_1;

  task show_control;
    begin
      $display("  o_rx_tready=%b o_ref_tready=%b o_axi_awvalid=%b o_axi_wvalid=%b o_axi_wlast=%b",
               rx_tready, ref_tready, axi_awvalid, axi_wvalid, axi_wlast);
      $display(
          "  o_axi_bready=%b o_axi_arvalid=%b o_axi_rready=%b o_apb_pready=%b o_apb_pslverr=%b o_irq=%b",
          axi_bready, axi_arvalid, axi_rready, apb_pready, apb_pslverr, irq);
    end
  endtask

  `include "gate_reset_checks.svh"

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2.0) clk = ~clk;
  end

  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = 12'b0;
    hold_reset(RESET_VALUE, RESET_MASK);

    // Idle after release, from the first cycle out of reset
    for (cycle = reset_cycles; cycle < reset_cycles + IDLE_CHECKED; cycle = cycle + 1) begin
      #(PERIOD / 4.0);
      check_control("idle", IDLE_VALUE, IDLE_MASK);
      @(negedge clk);
    end

    // Registers at their reset values
    apb_read(12'h000, 32'h4C48_0110);  // ID
    apb_read(12'h008, 32'h0000_0001);  // STATUS: idle
    apb_read(12'h00C, 32'h0000_0000);  // IRQ_STATUS
    apb_read(12'h014, 32'h0000_0002);  // FRAME_CFG: 512 symbols
    apb_read(12'h020, 32'h0000_0038);  // CP_COUNT: 56
    apb_read(12'h050, 32'h0844_20C0);  // CFAR_CFG
    apb_read(12'h054, 32'h0100_0200);  // CFAR_ALPHA
    apb_read(12'h0C8, 32'h0000_0000);  // SYM_DROPPED
    apb_read(12'h100, 32'h0000_0088);  // CP_TABLE0: 136
    apb_read(12'h104, 32'h0000_0048);  // CP_TABLE1: 72

    finish_checks(OUTPUT_CHECKS, NUM_READS);
  end

endmodule
