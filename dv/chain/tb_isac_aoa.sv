// Four Lhotse-ISAC blocks of a 4 x 4 array and lh_aoa on their channel maps, one shared memory
module tb_isac_aoa;
  import lh_pkg::*;
  import lh_dv_pkg::*;
  import lh_aoa_dv_pkg::*;

  localparam int BLOCKS = 4;
  localparam int MASTERS = BLOCKS + 1;
  localparam int ESTIMATOR = BLOCKS;
  localparam int SYMBOLS = 128;
  localparam int MARKER_OFFSET = 37;
  localparam int SCENE_SEED = 1;
  localparam int NUM_TARGETS = 3;
  localparam int LIST_BLOCK = 0;
  localparam real PI = 3.14159265358979323846;

  // Directions of the three targets, well apart and off the beam grid
  localparam real TARGET_U[NUM_TARGETS] = '{0.35, -0.55, 0.10};
  localparam real TARGET_V[NUM_TARGETS] = '{-0.20, 0.30, 0.60};

  // The estimator specification gives no accuracy figure, so we hold every
  // target to the bound the estimator's own tests use against their scenes.
  localparam real DIRECTION_BOUND = 0.01;

  // Lhotse-ISAC regions of block b at base + b x stride
  localparam longint unsigned CT_BASE = 64'h01_2000_0000;
  localparam longint unsigned CT_STRIDE = 64'h100_0000;
  localparam longint unsigned MAP_BASE = 64'h00_4000_0000;
  localparam longint unsigned MAP_STRIDE = 64'h20_0000;
  localparam longint unsigned LIST_BASE = 64'h00_8000_0000;
  localparam longint unsigned LIST_STRIDE = 64'h10_0000;
  localparam longint unsigned CHAN_BASE = 64'h00_C000_0000;
  localparam longint unsigned CHAN_STRIDE = 64'h100_0000;
  localparam longint unsigned RESULT_BASE = 64'h00_9000_0000;

  // Estimator registers
  localparam logic [APB_ADDR_W-1:0] AOA_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] AOA_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] AOA_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] AOA_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] AOA_CFG = 12'h018;
  localparam logic [APB_ADDR_W-1:0] AOA_LAST_FLAGS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] AOA_LIST_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] AOA_LIST_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] AOA_RESULT_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] AOA_RESULT_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] AOA_CAP = 12'h030;
  localparam logic [APB_ADDR_W-1:0] AOA_SRC_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] AOA_ELEM_MAP0 = 12'h080;
  localparam logic [APB_ADDR_W-1:0] AOA_ELEM_MAP1 = 12'h084;
  localparam logic [APB_ADDR_W-1:0] AOA_CAL_BASE = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] AOA_JOBS_DONE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] AOA_ENTRIES_DONE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] AOA_ENTRIES_FLAGGED = 12'h108;
  localparam logic [APB_ADDR_W-1:0] AOA_AXI_ERRORS = 12'h110;
  localparam logic [31:0] RESULT_MAGIC = 32'h414F_484C;

  // Limits in clocks
  localparam longint COMMIT_LIMIT = 1_600_000;
  localparam longint DRAIN_LIMIT = 1_500_000;
  localparam longint JOB_LIMIT = 300_000;
  localparam int POLL_CYCLES = 200;

  // The first sample of the frame is in beat MARKER_OFFSET / 2 after the
  // marker beat, five clocks a beat with no gap, and we allow one beat.
  localparam int STAMP_DELAY = 5 * (MARKER_OFFSET / 2);
  localparam int STAMP_TOLERANCE = 5;

  // The M = 128 detector settings of the tracker chain, which find the three targets
  localparam lh_cfar_cfg_t CFAR_SCENE = '{
      os_mode: 1'b0,
      k: 5'd8,
      guard_r: 2'd2,
      train_r: 3'd4,
      guard_d: 3'd4,
      train_d: 4'd8,
      alpha_r: 16'h0200,
      alpha_d: 16'h01FA,
      min_range: 8'd0,
      max_range: 8'd255,
      det_cap: DET_CAP_RESET
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string outdir = ".";

  always #1.6276ns clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [63:0] time_base;
  initial time_base = {$urandom, 32'hFFFF_FFFF - 32'd200_000};
  always @(posedge clk) time_base <= time_base + 1;

  function automatic void fail(string message);  /*verilator no_inline_task*/
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Element (m, n) is received by block n on channel (m + n) mod 4, so each
  // block serves one column of the array and no element keeps its reset map entry
  function automatic int element_block(int e);  /*verilator no_inline_task*/
    return e % 4;
  endfunction

  function automatic int element_channel(int e);  /*verilator no_inline_task*/
    return (e / 4 + e % 4) % 4;
  endfunction

  function automatic int element_at(int b, int c);  /*verilator no_inline_task*/
    return 4 * ((c - b + 4) % 4) + b;
  endfunction

  // Ports of the five masters
  logic m_awvalid[MASTERS], m_awready[MASTERS];
  logic [AXI_ID_W-1:0] m_awid[MASTERS];
  logic [ADDR_W-1:0] m_awaddr[MASTERS];
  logic [AXI_LEN_W-1:0] m_awlen[MASTERS];
  logic [2:0] m_awsize[MASTERS];
  logic [1:0] m_awburst[MASTERS];
  logic m_wvalid[MASTERS], m_wready[MASTERS], m_wlast[MASTERS];
  logic [AXI_DATA_W-1:0] m_wdata[MASTERS];
  logic [AXI_STRB_W-1:0] m_wstrb[MASTERS];
  logic m_bvalid[MASTERS], m_bready[MASTERS];
  logic m_arvalid[MASTERS], m_arready[MASTERS];
  logic [AXI_ID_W-1:0] m_arid[MASTERS];
  logic [ADDR_W-1:0] m_araddr[MASTERS];
  logic [AXI_LEN_W-1:0] m_arlen[MASTERS];
  logic [2:0] m_arsize[MASTERS];
  logic [1:0] m_arburst[MASTERS];
  logic m_rvalid[MASTERS], m_rready[MASTERS];

  // Memory side
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  logic [AXI_ID_W-1:0] s_awid, s_bid, s_arid, s_rid;
  logic [ADDR_W-1:0] s_awaddr, s_araddr;
  logic [AXI_LEN_W-1:0] s_awlen, s_arlen;
  logic [2:0] s_awsize, s_arsize;
  logic [1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  logic [AXI_DATA_W-1:0] s_wdata, s_rdata;
  logic [AXI_STRB_W-1:0] s_wstrb;

  // The memory answers in the order it accepted the addresses, so B and R
  // go back to the masters through queues of the granted master.
  lh_axi_mem #(
      .LAT_MIN(4),
      .LAT_MAX(60),
      .AW_READY_PCT(70),
      .W_READY_PCT(80),
      .AR_READY_PCT(70),
      .B_VALID_PCT(80),
      .R_VALID_PCT(85),
      .REORDER(1'b0)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(s_awvalid),
      .o_awready(s_awready),
      .i_awid   (s_awid),
      .i_awaddr (s_awaddr),
      .i_awlen  (s_awlen),
      .i_awsize (s_awsize),
      .i_awburst(s_awburst),
      .i_wvalid (s_wvalid),
      .o_wready (s_wready),
      .i_wdata  (s_wdata),
      .i_wstrb  (s_wstrb),
      .i_wlast  (s_wlast),
      .o_bvalid (s_bvalid),
      .i_bready (s_bready),
      .o_bid    (s_bid),
      .o_bresp  (s_bresp),
      .i_arvalid(s_arvalid),
      .o_arready(s_arready),
      .i_arid   (s_arid),
      .i_araddr (s_araddr),
      .i_arlen  (s_arlen),
      .i_arsize (s_arsize),
      .i_arburst(s_arburst),
      .o_rvalid (s_rvalid),
      .i_rready (s_rready),
      .o_rid    (s_rid),
      .o_rdata  (s_rdata),
      .o_rresp  (s_rresp),
      .o_rlast  (s_rlast)
  );

  // Interconnect. An address grant holds until its handshake, round robin
  // between masters, and W follows the order of the granted AWs.
  int aw_lock = -1;
  int aw_last = 0;
  int ar_lock = -1;
  int ar_last = 0;
  int aw_grant;
  int ar_grant;
  int w_head = -1;
  int b_head = -1;
  int r_head = -1;
  int w_route[$];
  int b_route[$];
  int r_route[$];

  always_comb begin
    aw_grant = aw_lock;
    for (int k = 1; k <= MASTERS; k++)
      if (aw_grant < 0 && m_awvalid[(aw_last+k)%MASTERS]) aw_grant = (aw_last + k) % MASTERS;
    ar_grant = ar_lock;
    for (int k = 1; k <= MASTERS; k++)
      if (ar_grant < 0 && m_arvalid[(ar_last+k)%MASTERS]) ar_grant = (ar_last + k) % MASTERS;
  end

  always_comb begin
    s_awvalid = aw_grant >= 0 && m_awvalid[aw_grant];
    s_awid = aw_grant >= 0 ? m_awid[aw_grant] : '0;
    s_awaddr = aw_grant >= 0 ? m_awaddr[aw_grant] : '0;
    s_awlen = aw_grant >= 0 ? m_awlen[aw_grant] : '0;
    s_awsize = aw_grant >= 0 ? m_awsize[aw_grant] : '0;
    s_awburst = aw_grant >= 0 ? m_awburst[aw_grant] : '0;
    s_arvalid = ar_grant >= 0 && m_arvalid[ar_grant];
    s_arid = ar_grant >= 0 ? m_arid[ar_grant] : '0;
    s_araddr = ar_grant >= 0 ? m_araddr[ar_grant] : '0;
    s_arlen = ar_grant >= 0 ? m_arlen[ar_grant] : '0;
    s_arsize = ar_grant >= 0 ? m_arsize[ar_grant] : '0;
    s_arburst = ar_grant >= 0 ? m_arburst[ar_grant] : '0;
    s_wvalid = w_head >= 0 && m_wvalid[w_head];
    s_wdata = w_head >= 0 ? m_wdata[w_head] : '0;
    s_wstrb = w_head >= 0 ? m_wstrb[w_head] : '0;
    s_wlast = w_head >= 0 && m_wlast[w_head];
    s_bready = b_head >= 0 && m_bready[b_head];
    s_rready = r_head >= 0 && m_rready[r_head];
    for (int i = 0; i < MASTERS; i++) begin
      m_awready[i] = i == aw_grant && s_awready;
      m_arready[i] = i == ar_grant && s_arready;
      m_wready[i] = i == w_head && s_wready;
      m_bvalid[i] = i == b_head && s_bvalid;
      m_rvalid[i] = i == r_head && s_rvalid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lock <= -1;
      ar_lock <= -1;
      w_route.delete();
      b_route.delete();
      r_route.delete();
      w_head <= -1;
      b_head <= -1;
      r_head <= -1;
    end else begin
      if (s_awvalid && s_awready) begin
        aw_lock <= -1;
        aw_last <= aw_grant;
        w_route.push_back(aw_grant);
        b_route.push_back(aw_grant);
      end else aw_lock <= s_awvalid ? aw_grant : -1;
      if (s_arvalid && s_arready) begin
        ar_lock <= -1;
        ar_last <= ar_grant;
        r_route.push_back(ar_grant);
      end else ar_lock <= s_arvalid ? ar_grant : -1;
      if (s_wvalid && s_wready && s_wlast) void'(w_route.pop_front());
      if (s_bvalid && b_head < 0) fail("write response with no write outstanding");
      if (s_bvalid && s_bready) void'(b_route.pop_front());
      if (s_rvalid && r_head < 0) fail("read data with no read outstanding");
      if (s_rvalid && s_rready && s_rlast) void'(r_route.pop_front());
      w_head <= w_route.size() > 0 ? w_route[0] : -1;
      b_head <= b_route.size() > 0 ? b_route[0] : -1;
      r_head <= r_route.size() > 0 ? r_route[0] : -1;
    end
  end

  // Blocks with their radios, mappers and APB hosts. Block 0's marker goes to
  // every block, and every radio starts in the same cycle.
  logic tx_marker[BLOCKS];
  logic isac_irq[BLOCKS];

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    logic [NUM_CH-1:0] rx_tvalid;
    logic [NUM_CH-1:0][63:0] rx_tdata;
    logic [NUM_CH-1:0] rx_tready;
    logic ref_tvalid, ref_tready, ref_tlast, ref_tuser;
    logic [31:0] ref_tdata;
    logic psel, penable, pwrite, pready, pslverr;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata, prdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;

    lh_radio u_radio (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .o_tvalid   (rx_tvalid),
        .o_tdata    (rx_tdata),
        .i_tready   (rx_tready),
        .o_tx_marker(tx_marker[b])
    );

    lh_mapper u_mapper (
        .i_clk      (clk),
        .i_tx_marker(tx_marker[0]),
        .o_tvalid   (ref_tvalid),
        .i_tready   (ref_tready),
        .o_tdata    (ref_tdata),
        .o_tlast    (ref_tlast),
        .o_tuser    (ref_tuser)
    );

    lh_apb_host u_apb (
        .i_clk    (clk),
        .o_psel   (psel),
        .o_penable(penable),
        .o_pwrite (pwrite),
        .o_paddr  (paddr),
        .o_pwdata (pwdata),
        .o_pstrb  (pstrb),
        .o_pprot  (pprot),
        .i_prdata (prdata),
        .i_pready (pready),
        .i_pslverr(pslverr)
    );

    lh_isac u_isac (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_test_en    (1'b0),
        .i_rx_tvalid  (rx_tvalid),
        .i_rx_tdata   (rx_tdata),
        .o_rx_tready  (rx_tready),
        .i_tx_marker  (tx_marker[0]),
        .i_time       (time_base),
        .i_ref_tvalid (ref_tvalid),
        .o_ref_tready (ref_tready),
        .i_ref_tdata  (ref_tdata),
        .i_ref_tlast  (ref_tlast),
        .i_ref_tuser  (ref_tuser),
        .o_axi_awvalid(m_awvalid[b]),
        .i_axi_awready(m_awready[b]),
        .o_axi_awid   (m_awid[b]),
        .o_axi_awaddr (m_awaddr[b]),
        .o_axi_awlen  (m_awlen[b]),
        .o_axi_awsize (m_awsize[b]),
        .o_axi_awburst(m_awburst[b]),
        .o_axi_wvalid (m_wvalid[b]),
        .i_axi_wready (m_wready[b]),
        .o_axi_wdata  (m_wdata[b]),
        .o_axi_wstrb  (m_wstrb[b]),
        .o_axi_wlast  (m_wlast[b]),
        .i_axi_bvalid (m_bvalid[b]),
        .o_axi_bready (m_bready[b]),
        .i_axi_bid    (s_bid),
        .i_axi_bresp  (s_bresp),
        .o_axi_arvalid(m_arvalid[b]),
        .i_axi_arready(m_arready[b]),
        .o_axi_arid   (m_arid[b]),
        .o_axi_araddr (m_araddr[b]),
        .o_axi_arlen  (m_arlen[b]),
        .o_axi_arsize (m_arsize[b]),
        .o_axi_arburst(m_arburst[b]),
        .i_axi_rvalid (m_rvalid[b]),
        .o_axi_rready (m_rready[b]),
        .i_axi_rid    (s_rid),
        .i_axi_rdata  (s_rdata),
        .i_axi_rresp  (s_rresp),
        .i_axi_rlast  (s_rlast),
        .i_apb_psel   (psel),
        .i_apb_penable(penable),
        .i_apb_pwrite (pwrite),
        .i_apb_paddr  (paddr),
        .i_apb_pwdata (pwdata),
        .i_apb_pstrb  (pstrb),
        .i_apb_pprot  (pprot),
        .o_apb_prdata (prdata),
        .o_apb_pready (pready),
        .o_apb_pslverr(pslverr),
        .o_irq        (isac_irq[b])
    );
  end

  // Estimator
  logic aoa_psel, aoa_penable, aoa_pwrite, aoa_pready, aoa_pslverr;
  logic [APB_ADDR_W-1:0] aoa_paddr;
  logic [APB_DATA_W-1:0] aoa_pwdata, aoa_prdata;
  logic [3:0] aoa_pstrb;
  logic [2:0] aoa_pprot;
  logic aoa_irq;

  lh_apb_host u_aoa_apb (
      .i_clk    (clk),
      .o_psel   (aoa_psel),
      .o_penable(aoa_penable),
      .o_pwrite (aoa_pwrite),
      .o_paddr  (aoa_paddr),
      .o_pwdata (aoa_pwdata),
      .o_pstrb  (aoa_pstrb),
      .o_pprot  (aoa_pprot),
      .i_prdata (aoa_prdata),
      .i_pready (aoa_pready),
      .i_pslverr(aoa_pslverr)
  );

  lh_aoa u_aoa (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (1'b0),
      .o_axi_awvalid(m_awvalid[ESTIMATOR]),
      .i_axi_awready(m_awready[ESTIMATOR]),
      .o_axi_awid   (m_awid[ESTIMATOR]),
      .o_axi_awaddr (m_awaddr[ESTIMATOR]),
      .o_axi_awlen  (m_awlen[ESTIMATOR]),
      .o_axi_awsize (m_awsize[ESTIMATOR]),
      .o_axi_awburst(m_awburst[ESTIMATOR]),
      .o_axi_wvalid (m_wvalid[ESTIMATOR]),
      .i_axi_wready (m_wready[ESTIMATOR]),
      .o_axi_wdata  (m_wdata[ESTIMATOR]),
      .o_axi_wstrb  (m_wstrb[ESTIMATOR]),
      .o_axi_wlast  (m_wlast[ESTIMATOR]),
      .i_axi_bvalid (m_bvalid[ESTIMATOR]),
      .o_axi_bready (m_bready[ESTIMATOR]),
      .i_axi_bid    (s_bid),
      .i_axi_bresp  (s_bresp),
      .o_axi_arvalid(m_arvalid[ESTIMATOR]),
      .i_axi_arready(m_arready[ESTIMATOR]),
      .o_axi_arid   (m_arid[ESTIMATOR]),
      .o_axi_araddr (m_araddr[ESTIMATOR]),
      .o_axi_arlen  (m_arlen[ESTIMATOR]),
      .o_axi_arsize (m_arsize[ESTIMATOR]),
      .o_axi_arburst(m_arburst[ESTIMATOR]),
      .i_axi_rvalid (m_rvalid[ESTIMATOR]),
      .o_axi_rready (m_rready[ESTIMATOR]),
      .i_axi_rid    (s_rid),
      .i_axi_rdata  (s_rdata),
      .i_axi_rresp  (s_rresp),
      .i_axi_rlast  (s_rlast),
      .i_apb_psel   (aoa_psel),
      .i_apb_penable(aoa_penable),
      .i_apb_pwrite (aoa_pwrite),
      .i_apb_paddr  (aoa_paddr),
      .i_apb_pwdata (aoa_pwdata),
      .i_apb_pstrb  (aoa_pstrb),
      .i_apb_pprot  (aoa_pprot),
      .o_apb_prdata (aoa_prdata),
      .o_apb_pready (aoa_pready),
      .o_apb_pslverr(aoa_pslverr),
      .o_irq        (aoa_irq)
  );

  // No error response on the shared memory
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_bvalid && s_bresp != AXI_RESP_OKAY) fail($sformatf("write response %0d", s_bresp));
      if (s_rvalid && s_rresp != AXI_RESP_OKAY) fail($sformatf("read response %0d", s_rresp));
    end
  end

  // Marker time, for the stamps
  logic [63:0] marker_time;
  int markers = 0;
  always @(posedge clk) begin
    if (tx_marker[0]) begin
      marker_time <= time_base;
      markers <= markers + 1;
    end
  end

  // Register access
  task automatic isac_write(int b, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    case (b)
      0: g_block[0].u_apb.write(addr, data, slverr);
      1: g_block[1].u_apb.write(addr, data, slverr);
      2: g_block[2].u_apb.write(addr, data, slverr);
      default: g_block[3].u_apb.write(addr, data, slverr);
    endcase
    if (slverr) fail($sformatf("block %0d write %h = %h: PSLVERR", b, addr, data));
  endtask

  task automatic isac_read(int b, logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    case (b)
      0: g_block[0].u_apb.read(addr, data, slverr);
      1: g_block[1].u_apb.read(addr, data, slverr);
      2: g_block[2].u_apb.read(addr, data, slverr);
      default: g_block[3].u_apb.read(addr, data, slverr);
    endcase
    if (slverr) fail($sformatf("block %0d read %h: PSLVERR", b, addr));
  endtask

  task automatic aoa_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_aoa_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("estimator write %h = %h: PSLVERR", addr, data));
  endtask

  task automatic aoa_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_aoa_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("estimator read %h: PSLVERR", addr));
  endtask

  function automatic logic [31:0] mem_word(longint unsigned addr);  /*verilator no_inline_task*/
    logic [127:0] beat;
    beat = u_mem.peek(addr);
    return beat[32*int'(addr[3:2])+:32];
  endfunction

  function automatic void read_header(longint unsigned addr, output logic [31:0] words[16]);  /*verilator no_inline_task*/
    for (int w = 0; w < 16; w++) words[w] = mem_word(addr + 64'(4 * w));
  endfunction

  // Scenes, one per block: the same targets, references and path phases, with
  // each element's steering phase, a front-end phase and noise of its own
  lh_scene scenes[BLOCKS];
  real front_phase[BLOCKS][NUM_CH];

  function automatic void make_scenes();  /*verilator no_inline_task*/
    for (int b = 0; b < BLOCKS; b++) begin
      scenes[b] = new(SCENE_SEED);
      scenes[b].add_standard_targets();
      scenes[b].marker_offset = MARKER_OFFSET;
      scenes[b].finish();
      scenes[b].noise_block = b;
      for (int c = 0; c < NUM_CH; c++) begin
        front_phase[b][c] = 2.0 * PI * scenes[b].uniform(2, NUM_CH * b + c, 0);
        scenes[b].channel_phase[c] = front_phase[b][c];
      end
      for (int p = 0; p < scenes[b].num_reflectors(); p++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          int e = element_at(b, c);
          scenes[b].element_phase.push_back(PI * ((e % 4) * TARGET_U[p] + (e / 4) * TARGET_V[p]));
        end
      end
    end
  endfunction

  // Setup
  task automatic program_isac(int b);  /*verilator no_inline_task*/
    longint unsigned ct = CT_BASE + CT_STRIDE * b;
    longint unsigned map = MAP_BASE + MAP_STRIDE * b;
    longint unsigned list = LIST_BASE + LIST_STRIDE * b;
    longint unsigned chan = CHAN_BASE + CHAN_STRIDE * b;
    isac_write(b, REG_CT_BASE_LO, 32'(ct));
    isac_write(b, REG_CT_BASE_HI, 32'(ct >> 32));
    isac_write(b, REG_MAP_BASE_LO, 32'(map));
    isac_write(b, REG_MAP_BASE_HI, 32'(map >> 32));
    isac_write(b, REG_LIST_BASE_LO, 32'(list));
    isac_write(b, REG_LIST_BASE_HI, 32'(list >> 32));
    isac_write(b, REG_CHAN_BASE_LO, 32'(chan));
    isac_write(b, REG_CHAN_BASE_HI, 32'(chan >> 32));
    isac_write(b, REG_MARKER_OFFSET, 32'(MARKER_OFFSET));
    isac_write(b, REG_RANGE_START, 32'h0);
    isac_write(b, REG_FRAME_CFG, 32'(FLEN_128) | 32'h1 << FCFG_CHAN_EN);
    isac_write(b, REG_CFAR_CFG, 32'(CFAR_SCENE.os_mode) << CCFG_MODE |
               32'(CFAR_SCENE.k) << CCFG_K_LSB | 32'(CFAR_SCENE.guard_r) << CCFG_GUARD_R_LSB |
               32'(CFAR_SCENE.train_r) << CCFG_TRAIN_R_LSB |
               32'(CFAR_SCENE.guard_d) << CCFG_GUARD_D_LSB |
               32'(CFAR_SCENE.train_d) << CCFG_TRAIN_D_LSB);
    isac_write(b, REG_CFAR_ALPHA, {CFAR_SCENE.alpha_d, CFAR_SCENE.alpha_r});
    isac_write(b, REG_CFAR_RANGE, {16'd0, CFAR_SCENE.max_range, CFAR_SCENE.min_range});
    isac_write(b, REG_DET_CAP, 32'(CFAR_SCENE.det_cap));
  endtask

  // Poll STATUS of every block until the bits under mask equal value
  task automatic wait_blocks(logic [31:0] mask, logic [31:0] value, longint limit, string what);  /*verilator no_inline_task*/
    logic [31:0] status[BLOCKS];
    longint deadline;
    bit done;
    deadline = cycle + limit;
    do begin
      repeat (POLL_CYCLES) @(posedge clk);
      done = 1'b1;
      for (int b = 0; b < BLOCKS; b++) begin
        isac_read(b, REG_STATUS, status[b]);
        if ((status[b] & mask) != value) done = 1'b0;
      end
    end while (!done && cycle < deadline);
    if (!done) begin
      fail($sformatf("no %s after %0d cycles (STATUS %h %h %h %h)", what, limit, status[0],
                     status[1], status[2], status[3]));
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

  // One frame from one marker. ENABLE is cleared once the frame has started.
  task automatic run_frame();  /*verilator no_inline_task*/
    for (int b = 0; b < BLOCKS; b++) isac_write(b, REG_CTRL, 32'h1 << CTRL_ENABLE | 32'h1 << CTRL_COMMIT);
    fork
      g_block[0].u_radio.run(scenes[0], 0, SYMBOLS - 1);
      g_block[1].u_radio.run(scenes[1], 0, SYMBOLS - 1);
      g_block[2].u_radio.run(scenes[2], 0, SYMBOLS - 1);
      g_block[3].u_radio.run(scenes[3], 0, SYMBOLS - 1);
      g_block[0].u_mapper.send_frame(scenes[0], 0, SYMBOLS);
      g_block[1].u_mapper.send_frame(scenes[1], 0, SYMBOLS);
      g_block[2].u_mapper.send_frame(scenes[2], 0, SYMBOLS);
      g_block[3].u_mapper.send_frame(scenes[3], 0, SYMBOLS);
      begin
        wait_blocks(32'h1 << STATUS_COMMIT_PENDING, 32'h0, COMMIT_LIMIT, "frame start");
        for (int b = 0; b < BLOCKS; b++) isac_write(b, REG_CTRL, 32'h0);
      end
    join
  endtask

  // Frame outputs of every block
  int frame_ctx[BLOCKS];
  logic [31:0] chan_header[BLOCKS][16];
  logic [31:0] list_header[16];

  task automatic check_blocks();  /*verilator no_inline_task*/
    logic [31:0] framed, done, dropped, skipped, ref_errors, axi_errors, seq;
    logic [31:0] words[16];
    longint unsigned stamp;
    longint unsigned lost;

    wait_blocks(32'h1 << STATUS_IDLE, 32'h1 << STATUS_IDLE, DRAIN_LIMIT, "STATUS.IDLE");
    if (markers != 1) fail($sformatf("%0d markers", markers));

    for (int b = 0; b < BLOCKS; b++) begin
      isac_read(b, REG_SYM_FRAMED, framed);
      isac_read(b, REG_SYM_DONE, done);
      isac_read(b, REG_SYM_DROPPED, dropped);
      isac_read(b, REG_FRAMES_SKIPPED, skipped);
      isac_read(b, REG_REF_ERRORS, ref_errors);
      isac_read(b, REG_AXI_ERRORS, axi_errors);
      isac_read(b, REG_FRAME_SEQ, seq);
      $display("block %0d: framed %0d done %0d dropped %0d skipped %0d ref errors %0d AXI errors %0d",
               b, framed, done, dropped, skipped, ref_errors, axi_errors);
      if (framed != SYMBOLS || done != SYMBOLS || dropped != 0 || skipped != 0 || ref_errors != 0 ||
          axi_errors != 0 || seq != 0)
        fail($sformatf("block %0d: counters differ from a clean frame", b));
      lost = 0;
      case (b)
        0: for (int c = 0; c < NUM_CH; c++) lost += g_block[0].u_radio.beats_lost[c];
        1: for (int c = 0; c < NUM_CH; c++) lost += g_block[1].u_radio.beats_lost[c];
        2: for (int c = 0; c < NUM_CH; c++) lost += g_block[2].u_radio.beats_lost[c];
        default: for (int c = 0; c < NUM_CH; c++) lost += g_block[3].u_radio.beats_lost[c];
      endcase
      if (lost != 0) fail($sformatf("block %0d: %0d receive beats lost", b, lost));

      // The frame's context is the one whose channel map header is final
      frame_ctx[b] = -1;
      for (int k = 0; k < NUM_CTX; k++) begin
        read_header(CHAN_BASE + CHAN_STRIDE * b + 64'(CHAN_HDR_OFFSET) + 64'(64 * k), words);
        if (words[0] != CHAN_HDR_MAGIC || !words[4][0]) continue;
        if (frame_ctx[b] >= 0) fail($sformatf("block %0d: channel maps in contexts %0d and %0d", b,
                                              frame_ctx[b], k));
        frame_ctx[b] = k;
        chan_header[b] = words;
      end
      if (frame_ctx[b] < 0) begin
        fail($sformatf("block %0d: no final channel map header", b));
        continue;
      end
      words = chan_header[b];
      if (words[1] != 0 || words[2] != SYMBOLS || words[4] != 32'h1 || words[5] != 0 ||
          words[6] != 0 || words[7] != 32'(frame_ctx[b]))
        fail($sformatf("block %0d: channel map header seq %0d M %0d flags %h dropped %0d start %0d context %0d",
                       b, words[1], words[2], words[4], words[5], words[6], words[7]));

      // Blocks on one time base and one marker stamp the frame alike
      stamp = {words[HDR_STAMP_WORD+1], words[HDR_STAMP_WORD]};
      $display("block %0d: context %0d, stamp %0d clocks after the marker", b, frame_ctx[b],
               longint'(stamp - marker_time));
      if (longint'(stamp - marker_time) > STAMP_DELAY + STAMP_TOLERANCE ||
          longint'(stamp - marker_time) < STAMP_DELAY - STAMP_TOLERANCE)
        fail($sformatf("block %0d: stamp %0d clocks after the marker, %0d expected", b,
                       longint'(stamp - marker_time), STAMP_DELAY));
      if (b > 0 && frame_ctx[0] >= 0 &&
          {words[13], words[12]} != {chan_header[0][13], chan_header[0][12]})
        fail($sformatf("block %0d: stamp %h, block 0 has %h", b, {words[13], words[12]},
                       {chan_header[0][13], chan_header[0][12]}));
    end

    if (frame_ctx[LIST_BLOCK] < 0) return;
    read_header(LIST_BASE + LIST_STRIDE * LIST_BLOCK + 64'(LIST_CTX_STRIDE) * 64'(frame_ctx[LIST_BLOCK]),
                list_header);
    if (list_header[0] != LIST_HDR_MAGIC || list_header[1] != 0 || list_header[3] != 32'h1 ||
        list_header[5] != SYMBOLS || list_header[2] == 0 || list_header[2] != list_header[8] ||
        {list_header[13], list_header[12]} != {chan_header[LIST_BLOCK][13], chan_header[LIST_BLOCK][12]})
      fail($sformatf("block %0d list header: magic %h seq %0d count %0d flags %h M %0d found %0d stamp %h",
                     LIST_BLOCK, list_header[0], list_header[1], list_header[2], list_header[3],
                     list_header[5], list_header[8], {list_header[13], list_header[12]}));
    $display("block %0d: %0d detections", LIST_BLOCK, list_header[2]);
  endtask

  // Estimator job on the list of one block and the four channel maps
  lh_aoa_job job;
  lh_aoa_model model;
  logic [31:0] result_header[16];
  logic [31:0] results[$][4];
  int list_count;

  function automatic void make_job();  /*verilator no_inline_task*/
    job = new();
    job.list = LIST_BASE + LIST_STRIDE * LIST_BLOCK + 64'(LIST_CTX_STRIDE) * 64'(frame_ctx[LIST_BLOCK]);
    job.result = RESULT_BASE;
    job.cap = 1024;
    for (int s = 0; s < BLOCKS; s++) begin
      job.row_base[s] = CHAN_BASE + CHAN_STRIDE * s + 64'(CHAN_CTX_STRIDE) * 64'(frame_ctx[s]);
      job.header[s] = CHAN_BASE + CHAN_STRIDE * s + 64'(CHAN_HDR_OFFSET) + 64'(64 * frame_ctx[s]);
    end

    // Calibration takes out each element's front-end phase
    job.cal_en = 1'b1;
    for (int e = 0; e < 16; e++) begin
      real phase = front_phase[element_block(e)][element_channel(e)];
      job.elem_source[e] = 2'(element_block(e));
      job.elem_channel[e] = 2'(element_channel(e));
      job.cal_re[e] = lh_scene::nearest(32767.0 * $cos(phase));
      job.cal_im[e] = lh_scene::nearest(-32767.0 * $sin(phase));
    end
  endfunction

  task automatic run_job();  /*verilator no_inline_task*/
    logic [31:0] value;
    longint deadline;

    aoa_write(AOA_IRQ_ENABLE, 32'h3);
    aoa_write(AOA_LIST_LO, 32'(job.list) & 32'hFFFF_FFC0);
    aoa_write(AOA_LIST_HI, 32'(job.list >> 32));
    aoa_write(AOA_RESULT_LO, 32'(job.result) & 32'hFFFF_FFC0);
    aoa_write(AOA_RESULT_HI, 32'(job.result >> 32));
    aoa_write(AOA_CAP, 32'(job.cap));
    for (int s = 0; s < BLOCKS; s++) begin
      aoa_write(12'(32'(AOA_SRC_BASE) + 16 * s), 32'(job.row_base[s]) & 32'hFFFF_F000);
      aoa_write(12'(32'(AOA_SRC_BASE) + 16 * s + 4), 32'(job.row_base[s] >> 32));
      aoa_write(12'(32'(AOA_SRC_BASE) + 16 * s + 8), 32'(job.header[s]) & 32'hFFFF_FFC0);
      aoa_write(12'(32'(AOA_SRC_BASE) + 16 * s + 12), 32'(job.header[s] >> 32));
    end
    aoa_write(AOA_ELEM_MAP0, job.elem_map_word(0));
    aoa_write(AOA_ELEM_MAP1, job.elem_map_word(1));
    for (int e = 0; e < 16; e++) aoa_write(12'(AOA_CAL_BASE + 4 * e), job.cal_word(e));
    aoa_write(AOA_CFG, 32'(job.cal_en));
    aoa_write(AOA_CTRL, 32'h1);

    deadline = cycle + JOB_LIMIT;
    while (!aoa_irq && cycle < deadline) @(posedge clk);
    if (!aoa_irq) begin
      fail($sformatf("estimator: no interrupt after %0d cycles", JOB_LIMIT));
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    aoa_read(AOA_IRQ_STATUS, value);
    if (value != 32'h1) fail($sformatf("estimator: IRQ_STATUS %h, JOB_DONE alone expected", value));
    aoa_write(AOA_IRQ_STATUS, 32'h3);
    aoa_read(AOA_LAST_FLAGS, value);
    if (value != 32'h1) fail($sformatf("estimator: LAST_FLAGS %h, VALID alone expected", value));
    aoa_read(AOA_STATUS, value);
    if (value != 32'h1) fail($sformatf("estimator: STATUS %h after the job", value));
  endtask

  // The job's result list against the model on the same memory words
  task automatic check_results();  /*verilator no_inline_task*/
    lh_aoa_image image;
    logic [31:0] value;
    int mismatches = 0;

    read_header(job.result, result_header);
    list_count = int'(list_header[2]);
    results.delete();
    for (int i = 0; i < list_count; i++) begin
      logic [31:0] entry[4];
      for (int w = 0; w < 4; w++) entry[w] = mem_word(job.result + 64'(64 + 16 * i + 4 * w));
      results.push_back(entry);
    end

    if (result_header[0] != RESULT_MAGIC || result_header[1] != list_header[1] ||
        result_header[2] != 32'(list_count) || result_header[3] != 32'h1 ||
        result_header[4] != 32'(job.cap) || result_header[5] != SYMBOLS ||
        result_header[6] != list_header[6] || result_header[7] != list_header[2] ||
        result_header[12] != list_header[12] || result_header[13] != list_header[13])
      fail($sformatf("result header: magic %h seq %0d entries %0d flags %h cap %0d M %0d count %0d",
                     result_header[0], result_header[1], result_header[2], result_header[3],
                     result_header[4], result_header[5], result_header[7]));

    image = new();
    for (int beat = 0; beat < 4 + list_count; beat++)
      image.words[(job.list >> 4) + 64'(beat)] = u_mem.peek(job.list + 64'(16 * beat));
    for (int s = 0; s < BLOCKS; s++)
      for (int beat = 0; beat < 4; beat++)
        image.words[(job.header[s] >> 4) + 64'(beat)] = u_mem.peek(job.header[s] + 64'(16 * beat));
    for (int i = 0; i < list_count; i++) begin
      logic [31:0] word0 = mem_word(job.list + 64'(64 + 16 * i));
      for (int e = 0; e < 16; e++) begin
        longint unsigned addr = lh_aoa_model::element_addr(job, e, int'(word0[15:0]),
                                                           int'(word0[31:16]), SYMBOLS);
        image.words[addr>>4] = u_mem.peek(addr);
      end
    end
    model = new();
    model.run(job, image, image);

    for (int w = 0; w < 16; w++) begin
      if (result_header[w] == model.final_header[w]) continue;
      fail($sformatf("result header word %0d is %h, the model gives %h", w, result_header[w],
                     model.final_header[w]));
      mismatches++;
    end
    if (model.entries.size() != list_count)
      fail($sformatf("the model gives %0d entries for %0d", model.entries.size(), list_count));
    foreach (results[i]) begin
      if (i >= model.entries.size() || results[i] == model.entries[i]) continue;
      fail($sformatf("result entry %0d is %h %h %h %h, the model gives %h %h %h %h", i,
                     results[i][0], results[i][1], results[i][2], results[i][3],
                     model.entries[i][0], model.entries[i][1], model.entries[i][2],
                     model.entries[i][3]));
      mismatches++;
    end
    $display("MEASURE chain_aoa_model_mismatches %0d 0", mismatches);

    aoa_read(AOA_JOBS_DONE, value);
    if (value != 1) fail($sformatf("JOBS_DONE %0d", value));
    aoa_read(AOA_ENTRIES_DONE, value);
    if (value != 32'(list_count)) fail($sformatf("ENTRIES_DONE %0d for %0d entries", value, list_count));
    aoa_read(AOA_ENTRIES_FLAGGED, value);
    if (value != 32'(model.entries_flagged))
      fail($sformatf("ENTRIES_FLAGGED %0d, the model gives %0d", value, model.entries_flagged));
    aoa_read(AOA_AXI_ERRORS, value);
    if (value != 0) fail($sformatf("estimator AXI_ERRORS %0d", value));
  endtask

  // Distance on the circle of aliased directions, period 2
  function automatic real alias_distance(real a, real b);  /*verilator no_inline_task*/
    real d = a - b;
    while (d > 1.0) d -= 2.0;
    while (d < -1.0) d += 2.0;
    return d < 0.0 ? -d : d;
  endfunction

  function automatic int doppler_distance(int a, int b);  /*verilator no_inline_task*/
    int d = (a - b + SYMBOLS) % SYMBOLS;
    return d > SYMBOLS / 2 ? SYMBOLS - d : d;
  endfunction

  // Each target in exactly one entry within a bin of its cell, its direction
  // within the bound. Other entries are listed and left to the model and NumPy.
  int target_entry[NUM_TARGETS];
  int targets_checked = 0;

  task automatic check_targets();  /*verilator no_inline_task*/
    bit is_target[$];
    int extra = 0;
    foreach (results[i]) is_target.push_back(1'b0);

    for (int p = 0; p < NUM_TARGETS; p++) begin
      int row = scenes[0].expected_row(p, 0);
      int doppler = scenes[0].expected_column(p, SYMBOLS);
      int found = 0;
      target_entry[p] = -1;
      foreach (results[i]) begin
        int entry_row = int'(results[i][0][15:0]);
        int entry_doppler = int'(results[i][0][31:16]);
        if (entry_row - row > 1 || row - entry_row > 1 || doppler_distance(entry_doppler, doppler) > 1)
          continue;
        found++;
        target_entry[p] = i;
        is_target[i] = 1'b1;
      end
      if (found != 1) begin
        fail($sformatf("target %0d at row %0d, Doppler bin %0d: %0d entries", p, row, doppler, found));
        continue;
      end
      begin
        logic [31:0] entry[4] = results[target_entry[p]];
        real u = real'($signed(entry[1][15:0])) / 32768.0;
        real v = real'($signed(entry[1][31:16])) / 32768.0;
        real u_error = alias_distance(u, TARGET_U[p]);
        real v_error = alias_distance(v, TARGET_V[p]);
        $display("target %0d: entry %0d (row %0d, Doppler %0d), (u, v) = (%.5f, %.5f), scene (%.2f, %.2f)",
                 p, target_entry[p], entry[0][15:0], entry[0][31:16], u, v, TARGET_U[p], TARGET_V[p]);
        $display("MEASURE chain_aoa_u_error_target%0d %.5f %.3f", p, u_error, DIRECTION_BOUND);
        $display("MEASURE chain_aoa_v_error_target%0d %.5f %.3f", p, v_error, DIRECTION_BOUND);
        if (u_error > DIRECTION_BOUND || v_error > DIRECTION_BOUND)
          fail($sformatf("target %0d: (u, v) = (%.5f, %.5f), scene (%.2f, %.2f), bound %.3f", p, u, v,
                         TARGET_U[p], TARGET_V[p], DIRECTION_BOUND));
        if (entry[3][3:0] != 0) fail($sformatf("target %0d: entry flags %h", p, entry[3][3:0]));
        targets_checked++;
      end
    end

    foreach (results[i]) begin
      if (is_target[i]) continue;
      extra++;
      $display("extra detection: entry %0d (row %0d, Doppler %0d), (u, v) = (%.5f, %.5f), flags %h", i,
               results[i][0][15:0], results[i][0][31:16], real'($signed(results[i][1][15:0])) / 32768.0,
               real'($signed(results[i][1][31:16])) / 32768.0, results[i][3][3:0]);
    end
    $display("MEASURE chain_aoa_extra_detections %0d 0", extra);
  endtask

  // Maps, element map, calibration, targets and results for the NumPy beamscan
  task automatic dump_maps();  /*verilator no_inline_task*/
    int fd;
    fd = $fopen({outdir, "/chain_aoa_maps.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write the map file");
      return;
    end
    $fwrite(fd, "frame %0d %0d %0d\n", SYMBOLS, job.cal_en, list_count);
    for (int e = 0; e < 16; e++)
      $fwrite(fd, "element %0d %0d %0d %0d %0d\n", e, job.elem_source[e], job.elem_channel[e],
              job.cal_re[e], job.cal_im[e]);
    for (int p = 0; p < NUM_TARGETS; p++)
      $fwrite(fd, "target %0d %0d %.6f %.6f\n", p, target_entry[p], TARGET_U[p], TARGET_V[p]);
    foreach (results[i])
      $fwrite(fd, "result %0d %h %h %h %h %h\n", i, mem_word(job.list + 64'(64 + 16 * i)),
              results[i][0], results[i][1], results[i][2], results[i][3]);
    for (int s = 0; s < BLOCKS; s++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int n = 0; n < RANGE_BINS; n++) begin
          longint unsigned row = job.row_base[s] + 64'(4 * SYMBOLS * (256 * c + n));
          $fwrite(fd, "row %0d %0d %0d", s, c, n);
          for (int d = 0; d < SYMBOLS; d += 4) begin
            logic [127:0] beat = u_mem.peek(row + 64'(4 * d));
            $fwrite(fd, " %h %h %h %h", beat[31:0], beat[63:32], beat[95:64], beat[127:96]);
          end
          $fwrite(fd, "\n");
        end
      end
    end
    $fclose(fd);
  endtask

  initial begin
    void'($value$plusargs("outdir=%s", outdir));
    repeat (4_000_000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  initial begin
    make_scenes();
    for (int p = 0; p < NUM_TARGETS; p++)
      $display("target %0d: %.1f m at %.1f m/s, row %0d, Doppler bin %0d, (u, v) = (%.2f, %.2f)", p,
               scenes[0].distance[p], scenes[0].velocity[p], scenes[0].expected_row(p, 0),
               scenes[0].expected_column(p, SYMBOLS), TARGET_U[p], TARGET_V[p]);

    // The radios run without gaps, because channel 0 of every block must take
    // the frame's first beat in the same cycle for the stamps to agree
    g_block[0].u_radio.skew = '{0, 3, 7, 1};
    g_block[1].u_radio.skew = '{0, 6, 2, 4};
    g_block[2].u_radio.skew = '{0, 1, 5, 7};
    g_block[3].u_radio.skew = '{0, 7, 4, 2};
    g_block[0].u_mapper.stall_percent = 20;
    g_block[1].u_mapper.stall_percent = 20;
    g_block[2].u_mapper.stall_percent = 20;
    g_block[3].u_mapper.stall_percent = 20;

    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int b = 0; b < BLOCKS; b++) program_isac(b);

    run_frame();
    check_blocks();
    foreach (frame_ctx[b]) begin
      if (frame_ctx[b] >= 0 && list_header[2] != 0) continue;
      fail("no estimator job without every channel map and a list");
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end

    make_job();
    run_job();
    check_results();
    check_targets();
    dump_maps();
    if (targets_checked != NUM_TARGETS)
      fail($sformatf("%0d of %0d targets checked", targets_checked, NUM_TARGETS));
    $display("simulated %0d cycles", cycle);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
