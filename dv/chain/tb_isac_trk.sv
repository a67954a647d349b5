// Lhotse-ISAC detection lists of a moving-target scene tracked by lh_trk
module tb_isac_trk;
  import lh_pkg::*;
  import lh_dv_pkg::*;
  import lh_trk_dv_pkg::*;

  `include "lh_cfar_model.svh"

  localparam real CLOCK_HZ = 307.2e6;
  localparam int SYMBOLS = 128;
  localparam int MARKER_OFFSET = 37;
  localparam int SCENE_SEED = 1;
  localparam int NUM_TARGETS = 3;
  localparam int TAU_W = lh_trk_pkg::TAU_SCALE_W;

  // Lhotse-ISAC memory map
  localparam logic [ADDR_W-1:0] CT_BASE = 40'h01_2000_0000;
  localparam logic [ADDR_W-1:0] MAP_BASE = 40'h00_4000_0000;
  localparam logic [ADDR_W-1:0] LIST_BASE = 40'h00_8000_0000;
  localparam logic [ADDR_W-1:0] MAP_HDR_BASE = MAP_BASE + MAP_HDR_OFFSET;

  // Tracker memory map, a list and a track list per job
  localparam longint unsigned TRK_LIST_BASE = 64'h10_0000_0000;
  localparam longint unsigned TRK_TRACK_BASE = 64'h10_8000_0000;
  localparam longint unsigned JOB_STRIDE = 64'h8000;

  // Limits in clocks
  localparam longint COMMIT_LIMIT = 1_600_000;
  localparam longint DRAIN_LIMIT = 1_500_000;
  localparam longint JOB_LIMIT = 200_000;
  localparam int POLL_CYCLES = 200;

  // The peak row and Doppler bin quantize the truth to half a bin, 0.5 bin in
  // range and 2 units in velocity at M = 128, and we allow the filter 0.1 bin
  // and 0.5 unit more.
  localparam real RANGE_TOLERANCE = 0.6;
  localparam real VELOCITY_TOLERANCE = 2.5;

  // A stamp is taken at the beat that holds the frame's first sample, so two
  // stamps differ by the frame's samples at 2.5 clocks each, give or take a
  // beat and the radio's gaps.
  localparam longint STAMP_TOLERANCE = 32;

  // 12 dB in range and 15 dB in Doppler over the training mean, the M = 128
  // settings of the detector tests, which find the three targets and nothing else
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

  // Tracker register fields
  localparam logic [31:0] TRK_PUSH = 32'h1;
  localparam logic [31:0] TRK_IRQ_JOB_DONE = 32'h1;
  localparam logic [31:0] TRK_IRQ_ERROR = 32'h2;
  localparam logic [31:0] TRK_IRQ_ALL = 32'h7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1.6276ns clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Time base. Its low word carries between the second and third frames.
  logic [63:0] time_base;
  initial time_base = {$urandom, 32'hFFFF_FFFF - 32'd600_000};
  always @(posedge clk) time_base <= time_base + 1;

  function automatic void fail(string message);  /*verilator no_inline_task*/
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Radio and mapper
  logic [NUM_CH-1:0] rx_tvalid;
  logic [NUM_CH-1:0][63:0] rx_tdata;
  logic [NUM_CH-1:0] rx_tready;
  logic tx_marker;
  logic ref_tvalid;
  logic ref_tready;
  logic [31:0] ref_tdata;
  logic ref_tlast;
  logic ref_tuser;

  lh_radio u_radio (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_tvalid   (rx_tvalid),
      .o_tdata    (rx_tdata),
      .i_tready   (rx_tready),
      .o_tx_marker(tx_marker)
  );

  lh_mapper u_mapper (
      .i_clk      (clk),
      .i_tx_marker(tx_marker),
      .o_tvalid   (ref_tvalid),
      .i_tready   (ref_tready),
      .o_tdata    (ref_tdata),
      .o_tlast    (ref_tlast),
      .o_tuser    (ref_tuser)
  );

  // Lhotse-ISAC with its memory and APB host
  logic isac_awvalid, isac_awready, isac_wvalid, isac_wready, isac_wlast, isac_bvalid, isac_bready;
  logic isac_arvalid, isac_arready, isac_rvalid, isac_rready, isac_rlast;
  logic [AXI_ID_W-1:0] isac_awid, isac_bid, isac_arid, isac_rid;
  logic [ADDR_W-1:0] isac_awaddr, isac_araddr;
  logic [AXI_LEN_W-1:0] isac_awlen, isac_arlen;
  logic [2:0] isac_awsize, isac_arsize;
  logic [1:0] isac_awburst, isac_arburst, isac_bresp, isac_rresp;
  logic [AXI_DATA_W-1:0] isac_wdata, isac_rdata;
  logic [AXI_STRB_W-1:0] isac_wstrb;
  logic isac_psel, isac_penable, isac_pwrite, isac_pready, isac_pslverr;
  logic [APB_ADDR_W-1:0] isac_paddr;
  logic [APB_DATA_W-1:0] isac_pwdata, isac_prdata;
  logic [3:0] isac_pstrb;
  logic [2:0] isac_pprot;
  logic isac_irq;

  lh_axi_mem #(
      .LAT_MIN(4),
      .LAT_MAX(60),
      .AW_READY_PCT(70),
      .W_READY_PCT(80),
      .AR_READY_PCT(70),
      .B_VALID_PCT(80),
      .R_VALID_PCT(85),
      .REORDER(1'b1)
  ) u_isac_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(isac_awvalid),
      .o_awready(isac_awready),
      .i_awid   (isac_awid),
      .i_awaddr (isac_awaddr),
      .i_awlen  (isac_awlen),
      .i_awsize (isac_awsize),
      .i_awburst(isac_awburst),
      .i_wvalid (isac_wvalid),
      .o_wready (isac_wready),
      .i_wdata  (isac_wdata),
      .i_wstrb  (isac_wstrb),
      .i_wlast  (isac_wlast),
      .o_bvalid (isac_bvalid),
      .i_bready (isac_bready),
      .o_bid    (isac_bid),
      .o_bresp  (isac_bresp),
      .i_arvalid(isac_arvalid),
      .o_arready(isac_arready),
      .i_arid   (isac_arid),
      .i_araddr (isac_araddr),
      .i_arlen  (isac_arlen),
      .i_arsize (isac_arsize),
      .i_arburst(isac_arburst),
      .o_rvalid (isac_rvalid),
      .i_rready (isac_rready),
      .o_rid    (isac_rid),
      .o_rdata  (isac_rdata),
      .o_rresp  (isac_rresp),
      .o_rlast  (isac_rlast)
  );

  lh_apb_host u_isac_apb (
      .i_clk    (clk),
      .o_psel   (isac_psel),
      .o_penable(isac_penable),
      .o_pwrite (isac_pwrite),
      .o_paddr  (isac_paddr),
      .o_pwdata (isac_pwdata),
      .o_pstrb  (isac_pstrb),
      .o_pprot  (isac_pprot),
      .i_prdata (isac_prdata),
      .i_pready (isac_pready),
      .i_pslverr(isac_pslverr)
  );

  lh_isac u_isac (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (1'b0),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .o_rx_tready  (rx_tready),
      .i_tx_marker  (tx_marker),
      .i_time       (time_base),
      .i_ref_tvalid (ref_tvalid),
      .o_ref_tready (ref_tready),
      .i_ref_tdata  (ref_tdata),
      .i_ref_tlast  (ref_tlast),
      .i_ref_tuser  (ref_tuser),
      .o_axi_awvalid(isac_awvalid),
      .i_axi_awready(isac_awready),
      .o_axi_awid   (isac_awid),
      .o_axi_awaddr (isac_awaddr),
      .o_axi_awlen  (isac_awlen),
      .o_axi_awsize (isac_awsize),
      .o_axi_awburst(isac_awburst),
      .o_axi_wvalid (isac_wvalid),
      .i_axi_wready (isac_wready),
      .o_axi_wdata  (isac_wdata),
      .o_axi_wstrb  (isac_wstrb),
      .o_axi_wlast  (isac_wlast),
      .i_axi_bvalid (isac_bvalid),
      .o_axi_bready (isac_bready),
      .i_axi_bid    (isac_bid),
      .i_axi_bresp  (isac_bresp),
      .o_axi_arvalid(isac_arvalid),
      .i_axi_arready(isac_arready),
      .o_axi_arid   (isac_arid),
      .o_axi_araddr (isac_araddr),
      .o_axi_arlen  (isac_arlen),
      .o_axi_arsize (isac_arsize),
      .o_axi_arburst(isac_arburst),
      .i_axi_rvalid (isac_rvalid),
      .o_axi_rready (isac_rready),
      .i_axi_rid    (isac_rid),
      .i_axi_rdata  (isac_rdata),
      .i_axi_rresp  (isac_rresp),
      .i_axi_rlast  (isac_rlast),
      .i_apb_psel   (isac_psel),
      .i_apb_penable(isac_penable),
      .i_apb_pwrite (isac_pwrite),
      .i_apb_paddr  (isac_paddr),
      .i_apb_pwdata (isac_pwdata),
      .i_apb_pstrb  (isac_pstrb),
      .i_apb_pprot  (isac_pprot),
      .o_apb_prdata (isac_prdata),
      .o_apb_pready (isac_pready),
      .o_apb_pslverr(isac_pslverr),
      .o_irq        (isac_irq)
  );

  // Tracker with a memory of its own, into which each list is copied
  logic trk_awvalid, trk_awready, trk_wvalid, trk_wready, trk_wlast, trk_bvalid, trk_bready;
  logic trk_arvalid, trk_arready, trk_rvalid, trk_rready, trk_rlast;
  logic [AXI_ID_W-1:0] trk_awid, trk_bid, trk_arid, trk_rid;
  logic [ADDR_W-1:0] trk_awaddr, trk_araddr;
  logic [AXI_LEN_W-1:0] trk_awlen, trk_arlen;
  logic [2:0] trk_awsize, trk_arsize;
  logic [1:0] trk_awburst, trk_arburst, trk_bresp, trk_rresp;
  logic [AXI_DATA_W-1:0] trk_wdata, trk_rdata;
  logic [AXI_STRB_W-1:0] trk_wstrb;
  logic trk_psel, trk_penable, trk_pwrite, trk_pready, trk_pslverr;
  logic [APB_ADDR_W-1:0] trk_paddr;
  logic [APB_DATA_W-1:0] trk_pwdata, trk_prdata;
  logic [3:0] trk_pstrb;
  logic [2:0] trk_pprot;
  logic trk_irq;

  lh_axi_mem #(
      .LAT_MIN(4),
      .LAT_MAX(40),
      .AW_READY_PCT(70),
      .W_READY_PCT(80),
      .AR_READY_PCT(70),
      .B_VALID_PCT(80),
      .R_VALID_PCT(85)
  ) u_trk_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(trk_awvalid),
      .o_awready(trk_awready),
      .i_awid   (trk_awid),
      .i_awaddr (trk_awaddr),
      .i_awlen  (trk_awlen),
      .i_awsize (trk_awsize),
      .i_awburst(trk_awburst),
      .i_wvalid (trk_wvalid),
      .o_wready (trk_wready),
      .i_wdata  (trk_wdata),
      .i_wstrb  (trk_wstrb),
      .i_wlast  (trk_wlast),
      .o_bvalid (trk_bvalid),
      .i_bready (trk_bready),
      .o_bid    (trk_bid),
      .o_bresp  (trk_bresp),
      .i_arvalid(trk_arvalid),
      .o_arready(trk_arready),
      .i_arid   (trk_arid),
      .i_araddr (trk_araddr),
      .i_arlen  (trk_arlen),
      .i_arsize (trk_arsize),
      .i_arburst(trk_arburst),
      .o_rvalid (trk_rvalid),
      .i_rready (trk_rready),
      .o_rid    (trk_rid),
      .o_rdata  (trk_rdata),
      .o_rresp  (trk_rresp),
      .o_rlast  (trk_rlast)
  );

  lh_apb_host u_trk_apb (
      .i_clk    (clk),
      .o_psel   (trk_psel),
      .o_penable(trk_penable),
      .o_pwrite (trk_pwrite),
      .o_paddr  (trk_paddr),
      .o_pwdata (trk_pwdata),
      .o_pstrb  (trk_pstrb),
      .o_pprot  (trk_pprot),
      .i_prdata (trk_prdata),
      .i_pready (trk_pready),
      .i_pslverr(trk_pslverr)
  );

  lh_trk u_trk (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (1'b0),
      .o_axi_awvalid(trk_awvalid),
      .i_axi_awready(trk_awready),
      .o_axi_awid   (trk_awid),
      .o_axi_awaddr (trk_awaddr),
      .o_axi_awlen  (trk_awlen),
      .o_axi_awsize (trk_awsize),
      .o_axi_awburst(trk_awburst),
      .o_axi_wvalid (trk_wvalid),
      .i_axi_wready (trk_wready),
      .o_axi_wdata  (trk_wdata),
      .o_axi_wstrb  (trk_wstrb),
      .o_axi_wlast  (trk_wlast),
      .i_axi_bvalid (trk_bvalid),
      .o_axi_bready (trk_bready),
      .i_axi_bid    (trk_bid),
      .i_axi_bresp  (trk_bresp),
      .o_axi_arvalid(trk_arvalid),
      .i_axi_arready(trk_arready),
      .o_axi_arid   (trk_arid),
      .o_axi_araddr (trk_araddr),
      .o_axi_arlen  (trk_arlen),
      .o_axi_arsize (trk_arsize),
      .o_axi_arburst(trk_arburst),
      .i_axi_rvalid (trk_rvalid),
      .o_axi_rready (trk_rready),
      .i_axi_rid    (trk_rid),
      .i_axi_rdata  (trk_rdata),
      .i_axi_rresp  (trk_rresp),
      .i_axi_rlast  (trk_rlast),
      .i_apb_psel   (trk_psel),
      .i_apb_penable(trk_penable),
      .i_apb_pwrite (trk_pwrite),
      .i_apb_paddr  (trk_paddr),
      .i_apb_pwdata (trk_pwdata),
      .i_apb_pstrb  (trk_pstrb),
      .i_apb_pprot  (trk_pprot),
      .o_apb_prdata (trk_prdata),
      .o_apb_pready (trk_pready),
      .o_apb_pslverr(trk_pslverr),
      .o_irq        (trk_irq)
  );

  // Register access
  task automatic isac_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_isac_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("Lhotse-ISAC write %h = %h: PSLVERR", addr, data));
  endtask

  task automatic isac_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_isac_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("Lhotse-ISAC read %h: PSLVERR", addr));
  endtask

  task automatic trk_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_trk_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("tracker write %h = %h: PSLVERR", addr, data));
  endtask

  task automatic trk_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_trk_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("tracker read %h: PSLVERR", addr));
  endtask

  // Frames as their headers arrive, by sequence number
  class frame_rec;
    int seq;
    int ctx = -1;
    bit map_done;
    bit list_done;
    logic [15:0][31:0] map_words;
    logic [15:0][31:0] list_words;
    logic [31:0] cells[];
    bit [31:0] entries[$][4];
  endclass

  frame_rec frames[int];
  mailbox #(frame_rec) lists = new();
  int detections_checked = 0;
  int list_mismatches = 0;

  function automatic frame_rec frame_of(int seq);  /*verilator no_inline_task*/
    if (!frames.exists(seq)) begin
      frames[seq] = new();
      frames[seq].seq = seq;
    end
    return frames[seq];
  endfunction

  // Lhotse-ISAC write monitor. W beats pair with AW in order, and B with the
  // oldest complete burst of its ID. Only header bursts keep their data.
  class write_burst;
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    int len;
    int beats;
    bit keep;
    logic [AXI_DATA_W-1:0] data[$];
  endclass

  write_burst aw_waiting[$];
  logic [AXI_DATA_W-1:0] w_waiting[$];
  write_burst b_waiting[4][$];
  logic [15:0][31:0] map_header[NUM_CTX];
  logic [15:0][31:0] list_header[NUM_CTX];

  function automatic int map_header_context(logic [ADDR_W-1:0] addr);  /*verilator no_inline_task*/
    if (addr < MAP_HDR_BASE || addr >= MAP_HDR_BASE + 40'(NUM_CTX * MAP_HDR_BYTES)) return -1;
    return int'((addr - MAP_HDR_BASE) / 40'(MAP_HDR_BYTES));
  endfunction

  function automatic int list_header_context(logic [ADDR_W-1:0] addr);  /*verilator no_inline_task*/
    if (addr < LIST_BASE || addr >= LIST_BASE + 40'(NUM_CTX) * LIST_CTX_STRIDE) return -1;
    if ((addr - LIST_BASE) % LIST_CTX_STRIDE >= 40'(LIST_HDR_BYTES)) return -1;
    return int'((addr - LIST_BASE) / LIST_CTX_STRIDE);
  endfunction

  function automatic logic [ADDR_W-1:0] list_region(int ctx);  /*verilator no_inline_task*/
    return LIST_BASE + 40'(ctx) * LIST_CTX_STRIDE;
  endfunction

  // Map cells as written, the detector's input
  function automatic void capture_cells(frame_rec f);  /*verilator no_inline_task*/
    logic [127:0] word;
    longint unsigned base;
    base = 64'(MAP_BASE) + 64'(f.ctx) * 64'(MAP_CTX_STRIDE);
    f.cells = new[RANGE_BINS * SYMBOLS];
    for (int index = 0; index < RANGE_BINS * SYMBOLS; index += 4) begin
      word = u_isac_mem.peek(base + 64'(4 * index));
      for (int lane = 0; lane < 4; lane++) f.cells[index+lane] = word[32*lane+:32];
    end
  endfunction

  // The list against the detector model on the map as written
  function automatic void check_detections(frame_rec f);  /*verilator no_inline_task*/
    lh_cfar_model::det_t dets[$];
    logic [31:0] header[16];
    logic [31:0] entry[4];
    int count;
    int bad;

    lh_cfar_model::detect(f.cells, SYMBOLS, 8'(f.map_words[3]), CFAR_SCENE, dets);
    lh_cfar_model::header_words(dets, SYMBOLS, CFAR_SCENE, 32'(f.seq), 32'h0, 0, f.ctx, 1'b1,
                                header);
    header[HDR_STAMP_WORD] = f.map_words[HDR_STAMP_WORD];
    header[HDR_STAMP_WORD+1] = f.map_words[HDR_STAMP_WORD+1];
    bad = 0;
    for (int w = 0; w < 16; w++) begin
      if (f.list_words[w] == header[w]) continue;
      fail($sformatf("frame %0d: list header word %0d is %h, the detector model gives %h", f.seq,
                     w, f.list_words[w], header[w]));
      bad++;
    end

    count = dets.size() < int'(CFAR_SCENE.det_cap) ? dets.size() : int'(CFAR_SCENE.det_cap);
    if (f.entries.size() != count) begin
      fail($sformatf("frame %0d: %0d list entries, the detector model gives %0d", f.seq,
                     f.entries.size(), count));
      bad++;
    end
    for (int i = 0; i < count && i < f.entries.size(); i++) begin
      lh_cfar_model::entry_words(dets[i], entry);
      for (int w = 0; w < 4; w++) begin
        if (f.entries[i][w] == entry[w]) continue;
        fail($sformatf("frame %0d: list entry %0d word %0d is %h, the detector model gives %h",
                       f.seq, i, w, f.entries[i][w], entry[w]));
        bad++;
      end
    end
    list_mismatches += bad;
    detections_checked++;
    if (bad == 0)
      $display("frame %0d: %0d detections, list equal to the detector model on the written map",
               f.seq, dets.size());
  endfunction

  function automatic void map_final(int ctx, logic [15:0][31:0] words);  /*verilator no_inline_task*/
    frame_rec f;
    f = frame_of(int'(words[1]));
    if (f.map_done) fail($sformatf("frame %0d: second final map header", f.seq));
    if (f.ctx >= 0 && f.ctx != ctx)
      fail($sformatf("frame %0d: headers at contexts %0d and %0d", f.seq, f.ctx, ctx));
    if (words[0] != MAP_HDR_MAGIC || words[2] != 32'(SYMBOLS) || words[4] != 32'h1 || words[5] != 0)
      fail($sformatf("frame %0d: map header magic %h, M %0d, flags %h, dropped %0d", f.seq,
                     words[0], words[2], words[4], words[5]));
    f.ctx = ctx;
    f.map_done = 1'b1;
    f.map_words = words;
    capture_cells(f);
    if (f.list_done) check_detections(f);
  endfunction

  // A final list header starts the frame's tracker job
  function automatic void list_final(int ctx, logic [15:0][31:0] words);  /*verilator no_inline_task*/
    frame_rec f;
    logic [127:0] word;
    bit [31:0] entry[4];
    f = frame_of(int'(words[1]));
    if (f.list_done) fail($sformatf("frame %0d: second final list header", f.seq));
    if (f.ctx >= 0 && f.ctx != ctx)
      fail($sformatf("frame %0d: headers at contexts %0d and %0d", f.seq, f.ctx, ctx));
    f.ctx = ctx;
    f.list_done = 1'b1;
    f.list_words = words;
    for (int i = 0; i < int'(words[2]) && i < DET_CAP_MAX; i++) begin
      word = u_isac_mem.peek(64'(list_region(ctx)) + 64'(LIST_HDR_BYTES + LIST_ENTRY_BYTES * i));
      for (int w = 0; w < 4; w++) entry[w] = word[32*w+:32];
      f.entries.push_back(entry);
    end
    void'(lists.try_put(f));
    if (f.map_done) check_detections(f);
  endfunction

  // Header words as written, final when the flags word has VALID
  function automatic void write_answered(write_burst b, logic [1:0] resp);  /*verilator no_inline_task*/
    logic [15:0][31:0] words;
    bit is_list;
    int ctx;
    int first_word;
    int flags_word;
    int word;

    if (resp != AXI_RESP_OKAY)
      fail($sformatf("Lhotse-ISAC write %h: response %0d", b.addr, resp));
    if (!b.keep) return;
    is_list = b.id == AXI_ID_LIST;
    ctx = is_list ? list_header_context(b.addr) : map_header_context(b.addr);
    words = is_list ? list_header[ctx] : map_header[ctx];
    first_word = int'(b.addr[5:0]) / 4;
    for (int beat = 0; beat < b.data.size(); beat++)
    for (int lane = 0; lane < 4; lane++) begin
      word = first_word + 4 * beat + lane;
      if (word < 16) words[word] = b.data[beat][32*lane+:32];
    end
    if (is_list) list_header[ctx] = words;
    else map_header[ctx] = words;

    flags_word = is_list ? 3 : 4;
    if (first_word > flags_word || first_word + 4 * b.data.size() <= flags_word) return;
    if (!words[flags_word][0]) return;
    if (is_list) list_final(ctx, words);
    else map_final(ctx, words);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting.delete();
      w_waiting.delete();
      for (int id = 0; id < 4; id++) b_waiting[id].delete();
    end else begin
      if (isac_awvalid && isac_awready) begin
        write_burst b;
        b = new();
        b.id = isac_awid;
        b.addr = isac_awaddr;
        b.len = int'(isac_awlen);
        b.beats = 0;
        b.keep = (isac_awid == AXI_ID_MAP && map_header_context(isac_awaddr) >= 0) ||
            (isac_awid == AXI_ID_LIST && list_header_context(isac_awaddr) >= 0);
        aw_waiting.push_back(b);
      end
      if (isac_wvalid && isac_wready) w_waiting.push_back(isac_wdata);
      while (aw_waiting.size() > 0 && w_waiting.size() > 0) begin
        logic [AXI_DATA_W-1:0] beat;
        beat = w_waiting.pop_front();
        aw_waiting[0].beats++;
        if (aw_waiting[0].keep) aw_waiting[0].data.push_back(beat);
        if (aw_waiting[0].beats == aw_waiting[0].len + 1) begin
          write_burst done;
          done = aw_waiting.pop_front();
          b_waiting[done.id].push_back(done);
        end
      end
      if (isac_bvalid && isac_bready) begin
        if (b_waiting[isac_bid].size() == 0)
          fail($sformatf("Lhotse-ISAC B response with ID %0d and no complete burst", isac_bid));
        else write_answered(b_waiting[isac_bid].pop_front(), isac_bresp);
      end
    end
  end

  // Tracker write data in order. With one write ID the bursts of the memory
  // log take the beats in turn.
  logic [AXI_DATA_W-1:0] trk_beats[$];
  always @(posedge clk) if (rst_n && trk_wvalid && trk_wready) trk_beats.push_back(trk_wdata);

  // Tracker jobs
  lh_trk_model model;
  lh_trk_pkg::lh_trk_cfg_t trk_cfg;
  int jobs_done = 0;
  int words_compared = 0;
  int word_mismatches = 0;
  int other_confirmed = 0;
  longint unsigned last_stamp;
  int last_seq;
  bit [31:0] last_tracks[$][12];
  int confirm_list[NUM_TARGETS] = '{default: 0};
  bit [31:0] target_track[NUM_TARGETS];
  real range_truth[NUM_TARGETS];
  real velocity_truth[NUM_TARGETS];
  real worst_range_error[NUM_TARGETS] = '{default: 0.0};
  real worst_velocity_error[NUM_TARGETS] = '{default: 0.0};
  lh_scene scene;

  function automatic bit [31:0] beat_word(logic [127:0] beat, int lane);  /*verilator no_inline_task*/
    return beat[32*lane+:32];
  endfunction

  function automatic string words_text(bit [31:0] words[$]);  /*verilator no_inline_task*/
    string text = "";
    foreach (words[w]) text = {text, $sformatf(" %h", words[w])};
    return text;
  endfunction

  function automatic void compare_words(string what, bit [31:0] seen[$], bit [31:0] expected[$]);  /*verilator no_inline_task*/
    int bad = 0;
    if (seen.size() != expected.size()) bad++;
    foreach (expected[w]) if (w < seen.size() && seen[w] != expected[w]) bad++;
    words_compared += expected.size();
    word_mismatches += bad;
    if (bad != 0)
      fail($sformatf("%s: %0d words differ\n  seen    %s\n  expected%s", what, bad,
                     words_text(seen), words_text(expected)));
  endfunction

  // Every word the job wrote to its track list against the model's
  function automatic void check_track_list(int job, longint unsigned track, lh_trk_job_out expected);  /*verilator no_inline_task*/
    bit [31:0] opening[16];
    bit [31:0] final_words[16];
    bit [31:0] seen[$];
    bit [31:0] model_words[$];
    bit [31:0] written[int][12];
    int beat_count[int];
    int headers = 0;
    int next_beat = 0;
    int entries_written;
    string label;

    label = $sformatf("track list %0d", job);
    for (int i = 0; i < u_trk_mem.num_bursts(); i++) begin
      longint unsigned addr;
      int len;
      if (!u_trk_mem.burst_done(i)) fail($sformatf("%s: burst %0d never answered", label, i));
      if (u_trk_mem.burst_resp(i) != AXI_RESP_OKAY)
        fail($sformatf("%s: burst %0d answered %0d", label, i, u_trk_mem.burst_resp(i)));
      if (!u_trk_mem.burst_write(i)) continue;
      addr = longint'(u_trk_mem.burst_addr(i));
      len  = int'(u_trk_mem.burst_len(i)) + 1;
      if (next_beat + len > trk_beats.size()) begin
        fail($sformatf("%s: write burst at %h has %0d of %0d beats", label, addr,
                       trk_beats.size() - next_beat, len));
        break;
      end
      if (addr == track) begin
        headers++;
        for (int w = 0; w < 16; w++) begin
          if (headers == 1) opening[w] = w / 4 < len ? beat_word(trk_beats[next_beat+w/4], w % 4) : '0;
          final_words[w] = w / 4 < len ? beat_word(trk_beats[next_beat+w/4], w % 4) : '0;
        end
      end else if (addr >= track + 64'(lh_trk_pkg::HDR_BYTES)) begin
        for (int k = 0; k < len; k++) begin
          int beat = int'((addr + 64'(16 * k) - track - 64'(lh_trk_pkg::HDR_BYTES)) / 16);
          beat_count[beat] = beat_count.exists(beat) ? beat_count[beat] + 1 : 1;
          for (int lane = 0; lane < 4; lane++)
            written[beat/3][4*(beat%3)+lane] = beat_word(trk_beats[next_beat+k], lane);
        end
      end else begin
        fail($sformatf("%s: write at %h inside the header", label, addr));
      end
      next_beat += len;
    end

    if (headers != 2) fail($sformatf("%s: %0d header writes", label, headers));
    seen.delete();
    model_words.delete();
    for (int w = 0; w < 16; w++) begin
      seen.push_back(opening[w]);
      model_words.push_back(expected.open_hdr[w]);
    end
    compare_words({label, " opening header"}, seen, model_words);
    seen.delete();
    model_words.delete();
    for (int w = 0; w < 16; w++) begin
      seen.push_back(final_words[w]);
      model_words.push_back(expected.final_hdr[w]);
    end
    compare_words({label, " final header"}, seen, model_words);

    entries_written = beat_count.num() / 3;
    foreach (beat_count[beat])
      if (beat_count[beat] != 1 || beat >= 3 * expected.entries.size())
        fail($sformatf("%s: entry beat %0d written %0d times", label, beat, beat_count[beat]));
    if (beat_count.num() != 3 * expected.entries.size())
      fail($sformatf("%s: %0d entry beats written, the model has %0d entries", label,
                     beat_count.num(), expected.entries.size()));

    last_tracks.delete();
    foreach (expected.entries[i]) begin
      bit [31:0] entry[12];
      seen.delete();
      model_words.delete();
      for (int w = 0; w < 12; w++) begin
        entry[w] = written.exists(i) ? written[i][w] : '0;
        seen.push_back(entry[w]);
        model_words.push_back(expected.entries[i][w]);
      end
      compare_words($sformatf("%s entry %0d", label, i), seen, model_words);
      last_tracks.push_back(entry);
    end
    if (entries_written != expected.entries.size())
      fail($sformatf("%s: %0d entries written, the model has %0d", label, entries_written,
                     expected.entries.size()));
  endfunction

  // Track fields
  function automatic int track_status(bit [31:0] words[12]);  /*verilator no_inline_task*/
    return int'(words[0][9:8]);
  endfunction

  function automatic real track_range(bit [31:0] words[12]);  /*verilator no_inline_task*/
    return real'($signed(words[4])) / 65536.0;
  endfunction

  function automatic real track_velocity(bit [31:0] words[12]);  /*verilator no_inline_task*/
    return real'($signed(words[5])) / 65536.0;
  endfunction

  function automatic real magnitude(real x);  /*verilator no_inline_task*/
    return x < 0.0 ? -x : x;
  endfunction

  function automatic bit near_target(bit [31:0] words[12], int p);  /*verilator no_inline_task*/
    real range_error = track_range(words) - range_truth[p];
    real velocity_error = track_velocity(words) - velocity_truth[p];
    return range_error <= RANGE_TOLERANCE && range_error >= -RANGE_TOLERANCE &&
        velocity_error <= VELOCITY_TOLERANCE && velocity_error >= -VELOCITY_TOLERANCE;
  endfunction

  // One job per list: copy, push, wait, then the model on the same list
  task automatic track_list(frame_rec f);  /*verilator no_inline_task*/
    lh_trk_job_in job_in;
    lh_trk_job_out job_out;
    longint unsigned list_addr;
    longint unsigned track_addr;
    longint unsigned stamp;
    longint expected_interval;
    longint deadline;
    logic [31:0] status;
    int job;
    int hits[NUM_TARGETS][$];

    job = jobs_done;
    list_addr = TRK_LIST_BASE + JOB_STRIDE * 64'(job);
    track_addr = TRK_TRACK_BASE + JOB_STRIDE * 64'(job);

    // Stamps one frame apart
    stamp = {f.list_words[HDR_STAMP_WORD+1], f.list_words[HDR_STAMP_WORD]};
    if (job > 0) begin
      expected_interval = (5 * (scene.symbol_start(SYMBOLS * f.seq) -
                                scene.symbol_start(SYMBOLS * last_seq))) / 2;
      $display("frame %0d: stamped %0d ticks after frame %0d, %0d expected", f.seq,
               longint'(stamp - last_stamp), last_seq, expected_interval);
      if (longint'(stamp - last_stamp) > expected_interval + STAMP_TOLERANCE ||
          longint'(stamp - last_stamp) < expected_interval - STAMP_TOLERANCE)
        fail($sformatf("frame %0d: stamp %0d ticks off", f.seq,
                       longint'(stamp - last_stamp) - expected_interval));
    end
    last_stamp = stamp;
    last_seq = f.seq;

    // List into the tracker's memory
    job_in = new();
    for (int w = 0; w < 16; w++) job_in.hdr[w] = f.list_words[w];
    job_in.hdr2 = job_in.hdr;
    job_in.entries = f.entries;
    for (int beat = 0; beat < 4; beat++)
      u_trk_mem.poke(list_addr + 64'(16 * beat), {job_in.hdr[4*beat+3], job_in.hdr[4*beat+2],
                                                 job_in.hdr[4*beat+1], job_in.hdr[4*beat]});
    foreach (f.entries[i])
      u_trk_mem.poke(list_addr + 64'(lh_trk_pkg::HDR_BYTES + 16 * i),
                     {f.entries[i][3], f.entries[i][2], f.entries[i][1], f.entries[i][0]});

    // Push and wait for the job's interrupt
    u_trk_mem.clear_log();
    trk_beats.delete();
    trk_write(lh_trk_pkg::REG_LIST_LO, 32'(list_addr) & 32'hFFFF_FFC0);
    trk_write(lh_trk_pkg::REG_LIST_HI, 32'(list_addr >> 32));
    trk_write(lh_trk_pkg::REG_TRACK_LO, 32'(track_addr) & 32'hFFFF_FFC0);
    trk_write(lh_trk_pkg::REG_TRACK_HI, 32'(track_addr >> 32));
    trk_write(lh_trk_pkg::REG_CTRL, TRK_PUSH);
    deadline = cycle + JOB_LIMIT;
    while (!trk_irq && cycle < deadline) @(posedge clk);
    if (!trk_irq) fail($sformatf("track list %0d: no interrupt after %0d cycles", job, JOB_LIMIT));
    trk_read(lh_trk_pkg::REG_IRQ_STATUS, status);
    if (status != TRK_IRQ_JOB_DONE) fail($sformatf("track list %0d: IRQ_STATUS %h", job, status));
    trk_write(lh_trk_pkg::REG_IRQ_STATUS, TRK_IRQ_ALL);

    model.cfg = trk_cfg;
    job_out = new();
    model.run_job(job_in, job_out);
    check_track_list(job, track_addr, job_out);

    // Tracks of this list against the truth at its stamp
    for (int p = 0; p < NUM_TARGETS; p++)
      range_truth[p] = scene.range_bin_at(p, scene.symbol_time(SYMBOLS * f.seq));
    $display("track list %0d (frame %0d, %0d detections): %0d entries, %0d confirmed, truth %.4f %.4f %.4f bins",
             job, f.seq, f.entries.size(), last_tracks.size(),
             job_out.final_hdr[lh_trk_pkg::TW_LIVE][22:16], range_truth[0], range_truth[1],
             range_truth[2]);
    foreach (last_tracks[i]) begin
      bit known = 1'b0;
      $display("  slot %0d ID %h status %0d: r %.4f bins, v %.4f units", last_tracks[i][0][5:0],
               last_tracks[i][1], track_status(last_tracks[i]), track_range(last_tracks[i]),
               track_velocity(last_tracks[i]));
      if (track_status(last_tracks[i]) != 1) continue;
      for (int p = 0; p < NUM_TARGETS; p++) begin
        if (!near_target(last_tracks[i], p)) continue;
        known = 1'b1;
        hits[p].push_back(i);
      end
      if (known) continue;
      other_confirmed++;
      fail($sformatf("track list %0d: confirmed track %h at %.3f bins, %.3f units is no target", job,
                     last_tracks[i][1], track_range(last_tracks[i]), track_velocity(last_tracks[i])));
    end

    // One confirmed track per target from its confirmation on, always the same
    for (int p = 0; p < NUM_TARGETS; p++) begin
      bit [31:0] words[12];
      real range_error;
      real velocity_error;
      if (hits[p].size() == 0) begin
        if (confirm_list[p] != 0)
          fail($sformatf("track list %0d: target %0d at %.3f bins has lost confirmed track %h", job,
                         p, range_truth[p], target_track[p]));
        continue;
      end
      if (hits[p].size() > 1)
        fail($sformatf("track list %0d: target %0d at %.3f bins has %0d confirmed tracks", job, p,
                       range_truth[p], hits[p].size()));
      words = last_tracks[hits[p][0]];
      if (confirm_list[p] == 0) begin
        confirm_list[p] = job + 1;
        target_track[p] = words[1];
      end else if (words[1] != target_track[p]) begin
        fail($sformatf("track list %0d: target %0d moved from track %h to %h", job, p,
                       target_track[p], words[1]));
      end
      range_error = magnitude(track_range(words) - range_truth[p]);
      velocity_error = magnitude(track_velocity(words) - velocity_truth[p]);
      if (range_error > worst_range_error[p]) worst_range_error[p] = range_error;
      if (velocity_error > worst_velocity_error[p]) worst_velocity_error[p] = velocity_error;
    end
    jobs_done++;
  endtask

  task automatic run_tracker();  /*verilator no_inline_task*/
    frame_rec f;
    forever begin
      lists.get(f);
      track_list(f);
    end
  endtask

  // Setup
  task automatic program_isac();  /*verilator no_inline_task*/
    isac_write(REG_CT_BASE_LO, CT_BASE[31:0]);
    isac_write(REG_CT_BASE_HI, 32'(CT_BASE[39:32]));
    isac_write(REG_MAP_BASE_LO, MAP_BASE[31:0]);
    isac_write(REG_MAP_BASE_HI, 32'(MAP_BASE[39:32]));
    isac_write(REG_LIST_BASE_LO, LIST_BASE[31:0]);
    isac_write(REG_LIST_BASE_HI, 32'(LIST_BASE[39:32]));
    isac_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
    isac_write(REG_RANGE_START, 32'h0);
    isac_write(REG_FRAME_CFG, 32'(FLEN_128));
    isac_write(REG_CFAR_CFG, 32'(CFAR_SCENE.os_mode) << CCFG_MODE | 32'(CFAR_SCENE.k) << CCFG_K_LSB |
               32'(CFAR_SCENE.guard_r) << CCFG_GUARD_R_LSB |
               32'(CFAR_SCENE.train_r) << CCFG_TRAIN_R_LSB |
               32'(CFAR_SCENE.guard_d) << CCFG_GUARD_D_LSB |
               32'(CFAR_SCENE.train_d) << CCFG_TRAIN_D_LSB);
    isac_write(REG_CFAR_ALPHA, {CFAR_SCENE.alpha_d, CFAR_SCENE.alpha_r});
    isac_write(REG_CFAR_RANGE, {16'd0, CFAR_SCENE.max_range, CFAR_SCENE.min_range});
    isac_write(REG_DET_CAP, 32'(CFAR_SCENE.det_cap));
  endtask

  // TAU_SCALE is range bins per velocity unit per tick, times 2^48. In the
  // radio model a reflector at velocity v (m/s) shrinks its delay at 2 v / c
  // and advances its phase at +2 v fc / c, so a positive Doppler bin closes
  // and the range falls at v / bin per second, with a bin of c / (2 fs) =
  // 1.2199 m. A velocity unit is a Doppler bin at M = 512, lambda / (2 x 512 x
  // T) = 1.1711 m/s with the mean symbol period T = 8.9286 us, and a tick is
  // a clock of the time base at 307.2 MHz. Then tau = -1.1711 / 1.2199 /
  // 307.2e6 = -3.125e-9 bins per unit per tick, and TAU_SCALE = -879,609.
  // +tau_scale_flip programs the wrong sign, to show that the run catches it.
  function automatic int tau_scale_of(lh_scene source);  /*verilator no_inline_task*/
    real bin_metres;
    real unit_mps;
    bin_metres = lh_scene::SPEED_OF_LIGHT / (2.0 * source.sample_rate);
    unit_mps = source.wavelength() / 2.0 / (512.0 * source.mean_symbol_period());
    return -int'($floor(unit_mps / CLOCK_HZ / bin_metres * (2.0 ** 48) + 0.5));
  endfunction

  task automatic program_tracker();  /*verilator no_inline_task*/
    logic [31:0] value;
    int tau_scale;
    tau_scale = tau_scale_of(scene);
    if ($test$plusargs("tau_scale_flip")) tau_scale = -tau_scale;
    $display("TAU_SCALE %0d (%.4e bins per unit per tick)", tau_scale, real'(tau_scale) / 2.0 ** 48);
    trk_cfg = lh_trk_model::cfg_reset();
    trk_cfg.tau_scale = TAU_W'(tau_scale);
    trk_write(lh_trk_pkg::REG_TAU_SCALE, 32'(unsigned'(trk_cfg.tau_scale)));
    trk_read(lh_trk_pkg::REG_TAU_SCALE, value);
    if (value != 32'(unsigned'(trk_cfg.tau_scale))) fail($sformatf("TAU_SCALE reads %h", value));
    trk_write(lh_trk_pkg::REG_IRQ_ENABLE, TRK_IRQ_JOB_DONE | TRK_IRQ_ERROR);
  endtask

  // Poll STATUS until the bits under mask equal value
  task automatic wait_isac_status(logic [31:0] mask, logic [31:0] value, longint limit,
                                  string what);  /*verilator no_inline_task*/
    logic [31:0] status;
    longint deadline;
    deadline = cycle + limit;
    do begin
      repeat (POLL_CYCLES) @(posedge clk);
      isac_read(REG_STATUS, status);
    end while ((status & mask) != value && cycle < deadline);
    if ((status & mask) != value) begin
      fail($sformatf("no %s after %0d cycles (STATUS %h)", what, limit, status));
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

  // Consecutive frames from one marker. Each frame commits the same settings
  // again, so the commit bit shows when it has started, and ENABLE is cleared
  // once the last one has.
  task automatic run_frames(int count);  /*verilator no_inline_task*/
    isac_write(REG_CTRL, 32'h1 << CTRL_ENABLE | 32'h1 << CTRL_COMMIT);
    fork
      u_radio.run(scene, 0, count * SYMBOLS - 1);
      for (int i = 0; i < count; i++) u_mapper.send_frame(scene, i * SYMBOLS, SYMBOLS);
      begin
        for (int i = 1; i <= count; i++) begin
          wait_isac_status(32'h1 << STATUS_COMMIT_PENDING, 32'h0, COMMIT_LIMIT,
                           $sformatf("start of frame %0d", i - 1));
          isac_write(REG_CTRL, i < count ? 32'h1 << CTRL_ENABLE | 32'h1 << CTRL_COMMIT : 32'h0);
        end
      end
    join
    for (int c = 0; c < NUM_CH; c++)
      if (u_radio.beats_lost[c] != 0)
        fail($sformatf("channel %0d: %0d receive beats lost", c, u_radio.beats_lost[c]));
  endtask

  // Lhotse-ISAC counters once idle
  task automatic check_isac(int count);  /*verilator no_inline_task*/
    logic [31:0] framed;
    logic [31:0] done;
    logic [31:0] dropped;
    logic [31:0] skipped;
    logic [31:0] ref_errors;
    logic [31:0] axi_errors;
    logic [31:0] seq;
    wait_isac_status(32'h1 << STATUS_IDLE, 32'h1 << STATUS_IDLE, DRAIN_LIMIT, "STATUS.IDLE");
    isac_read(REG_SYM_DONE, done);
    isac_read(REG_SYM_DROPPED, dropped);
    isac_read(REG_SYM_FRAMED, framed);
    isac_read(REG_FRAMES_SKIPPED, skipped);
    isac_read(REG_REF_ERRORS, ref_errors);
    isac_read(REG_AXI_ERRORS, axi_errors);
    isac_read(REG_FRAME_SEQ, seq);
    $display("Lhotse-ISAC: framed %0d done %0d dropped %0d skipped %0d ref errors %0d AXI errors %0d, FRAME_SEQ %0d",
             framed, done, dropped, skipped, ref_errors, axi_errors, seq);
    if (framed != 32'(count * SYMBOLS) || done != framed || dropped != 0 || skipped != 0 ||
        ref_errors != 0 || axi_errors != 0 || seq != 32'(count - 1))
      fail("Lhotse-ISAC counters differ from a clean run");
  endtask

  // Confirmed tracks of the last track list against the scene. Confirmed
  // tracks that are no target were counted in every list.
  task automatic check_tracks(int count);  /*verilator no_inline_task*/
    logic [31:0] value;

    trk_read(lh_trk_pkg::REG_JOBS_DONE, value);
    if (value != 32'(count)) fail($sformatf("JOBS_DONE %0d for %0d lists", value, count));
    if (detections_checked != count)
      fail($sformatf("%0d of %0d lists checked against the detector model", detections_checked,
                     count));

    for (int p = 0; p < NUM_TARGETS; p++) begin
      int found = 0;
      foreach (last_tracks[i]) begin
        if (track_status(last_tracks[i]) != 1 || !near_target(last_tracks[i], p)) continue;
        found++;
        $display("MEASURE chain_trk_range_error_target%0d_bins %.4f %.1f", p,
                 track_range(last_tracks[i]) - range_truth[p], RANGE_TOLERANCE);
        $display("MEASURE chain_trk_velocity_error_target%0d_units %.4f %.1f", p,
                 track_velocity(last_tracks[i]) - velocity_truth[p], VELOCITY_TOLERANCE);
      end
      $display("MEASURE chain_trk_worst_range_error_target%0d_bins %.4f %.1f", p,
               worst_range_error[p], RANGE_TOLERANCE);
      $display("MEASURE chain_trk_worst_velocity_error_target%0d_units %.4f %.1f", p,
               worst_velocity_error[p], VELOCITY_TOLERANCE);
      $display("MEASURE chain_trk_confirm_list_target%0d %0d %0d", p, confirm_list[p],
               trk_cfg.confirm_n);
      if (confirm_list[p] == 0) fail($sformatf("target %0d never confirmed", p));
      if (found != 1)
        fail($sformatf("target %0d at %.3f bins, %.3f units: %0d confirmed tracks", p,
                       range_truth[p], velocity_truth[p], found));
    end

    $display("MEASURE chain_trk_other_confirmed_tracks %0d 0", other_confirmed);
    $display("MEASURE chain_trk_list_mismatches %0d 0", list_mismatches);
    $display("MEASURE chain_trk_track_word_mismatches %0d 0", word_mismatches);
    $display("%0d track list words compared with the model", words_compared);
    if (words_compared == 0) fail("no track list word compared");
  endtask

  // Run length and watchdog
  int watchdog_cycles;
  int frame_count = 16;

  initial begin
    int frames_asked;
    frames_asked = frame_count;
    void'($value$plusargs("frames=%d", frames_asked));
    watchdog_cycles = 1_000_000 + 400_000 * frames_asked;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog at cycle %0d, %0d track lists", cycle, jobs_done);
  end

  initial begin
    longint deadline;
    void'($value$plusargs("frames=%d", frame_count));

    // The standard distances with speeds that move every target by more than
    // two bins in 16 frames, without crossings. A positive velocity closes.
    scene = new(SCENE_SEED);
    scene.add_reflector(6.0, -160.0, 10.0, 1'b1, 1'b1);
    scene.add_reflector(10.0, -200.0, 10.0, 1'b1, 1'b1);
    scene.add_reflector(21.0, 230.0, 10.0, 1'b1, 1'b1);
    scene.motion = 1'b1;
    scene.marker_offset = MARKER_OFFSET;
    scene.finish();

    // Travel between the first and last stamps, inside the kept bins
    for (int p = 0; p < NUM_TARGETS; p++) begin
      real first_bin;
      real last_bin;
      first_bin = scene.range_bin_at(p, 0.0);
      last_bin = scene.range_bin_at(p, scene.symbol_time(SYMBOLS * (frame_count - 1)));
      velocity_truth[p] = scene.doppler_bin(p, 512);
      $display("target %0d: %.1f m at %.1f m/s, %.4f to %.4f bins, %.4f units", p,
               scene.distance[p], scene.velocity[p], first_bin, last_bin, velocity_truth[p]);
      if (last_bin - first_bin < 2.0 && first_bin - last_bin < 2.0)
        fail($sformatf("target %0d moves %.3f bins over the run", p, last_bin - first_bin));
      if (first_bin < 0.5 || last_bin < 0.5 || first_bin > RANGE_BINS - 1.5 ||
          last_bin > RANGE_BINS - 1.5)
        fail($sformatf("target %0d leaves the kept bins", p));
    end

    // Reset and registers
    u_radio.gap_percent = 20;
    u_radio.skew = '{0, 3, 7, 1};
    u_mapper.stall_percent = 20;
    model = new();
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    program_isac();
    program_tracker();

    // Frames, with a tracker job per list as it arrives
    fork
      run_tracker();
    join_none
    run_frames(frame_count);
    deadline = cycle + DRAIN_LIMIT;
    while (jobs_done < frame_count && cycle < deadline) @(posedge clk);
    if (jobs_done != frame_count)
      fail($sformatf("%0d track lists of %0d frames", jobs_done, frame_count));

    check_isac(frame_count);
    check_tracks(frame_count);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
