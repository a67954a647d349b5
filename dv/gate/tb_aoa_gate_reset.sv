// Reset of the estimator's synthesized netlist from an all-X state, for Icarus
`timescale 1ns / 1ps

module tb_aoa_gate_reset;

  parameter integer RESET_CHECKED = 4;
  parameter integer IDLE_CHECKED = 48;

  localparam real PERIOD = 3.255;
  localparam integer NUM_READS = 12;

  localparam integer OUTPUT_CHECKS = RESET_CHECKED + IDLE_CHECKED;
  localparam integer CONTROL_BITS = 9;

  // Every access completes with no wait state
  localparam integer APB_WAIT_LIMIT = 0;

  reg clk;
  reg rst_n;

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

  // Inputs idle: memory ready with no response, no APB access until the reads
  lh_aoa dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_en(1'b0),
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

  // Expected values, with a mask of the bits the specification defines. In
  // reset every AXI valid and ready and PREADY are low. After reset no burst
  // is issued and no interrupt is pending, while the register reads below run.
  localparam [CONTROL_BITS-1:0] RESET_VALUE = 9'b0_0_0_0_0_0_0_0_0;
  localparam [CONTROL_BITS-1:0] RESET_MASK = 9'b1_1_0_1_1_1_1_0_0;
  localparam [CONTROL_BITS-1:0] IDLE_VALUE = 9'b0_0_0_0_0_0_0_0_0;
  localparam [CONTROL_BITS-1:0] IDLE_MASK = 9'b1_1_0_0_1_0_0_0_1;

  reg reads_done;

  task show_control;
    begin
      $display("  o_axi_awvalid=%b o_axi_wvalid=%b o_axi_wlast=%b o_axi_bready=%b o_axi_arvalid=%b",
               axi_awvalid, axi_wvalid, axi_wlast, axi_bready, axi_arvalid);
      $display("  o_axi_rready=%b o_apb_pready=%b o_apb_pslverr=%b o_irq=%b", axi_rready,
               apb_pready, apb_pslverr, irq);
    end
  endtask

  `include "gate_reset_checks.svh"

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2.0) clk = ~clk;
  end

  initial begin
    reads_done = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = 12'b0;
    hold_reset(RESET_VALUE, RESET_MASK);

    // The first read is offered in the first cycle out of reset
    apb_read(12'h000, 32'h4C41_0100);  // ID
    apb_read(12'h008, 32'h0000_0001);  // STATUS: idle
    apb_read(12'h00C, 32'h0000_0000);  // IRQ_STATUS
    apb_read(12'h010, 32'h0000_0000);  // IRQ_ENABLE
    apb_read(12'h018, 32'h0000_0000);  // CFG
    apb_read(12'h030, 32'h0000_0400);  // CAP: 1024
    apb_read(12'h080, 32'h7654_3210);  // ELEM_MAP0
    apb_read(12'h084, 32'hFEDC_BA98);  // ELEM_MAP1
    apb_read(12'h0C0, 32'h0000_7FFF);  // CAL0
    apb_read(12'h0FC, 32'h0000_7FFF);  // CAL15
    apb_read(12'h100, 32'h0000_0000);  // JOBS_DONE
    apb_read(12'h110, 32'h0000_0000);  // AXI_ERRORS
    reads_done = 1'b1;
  end

  // Control outputs from the first cycle out of reset, beside the reads
  initial begin
    wait (rst_n === 1'b1);
    repeat (IDLE_CHECKED) begin
      #(PERIOD / 4.0);
      check_control("idle", IDLE_VALUE, IDLE_MASK);
      @(negedge clk);
      cycle = cycle + 1;
    end
    wait (reads_done);
    finish_checks(OUTPUT_CHECKS, NUM_READS);
  end

endmodule
