// Top-level testbench of lh_isac with the radio, mapper, memory and APB models
module tb_isac #(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
);
  import lh_pkg::*;
  import lh_dv_pkg::*;

  `include "lh_cfar_model.svh"

  localparam real CLOCK_HZ = 307.2e6;
  localparam logic [ADDR_W-1:0] CT_BASE = 40'h01_2000_0000;
  localparam logic [ADDR_W-1:0] MAP_BASE = 40'h00_4000_0000;
  localparam logic [ADDR_W-1:0] LIST_BASE = 40'h00_8000_0000;
  localparam logic [ADDR_W-1:0] CT_REGION = 3 * CT_CTX_STRIDE;
  localparam logic [ADDR_W-1:0] MAP_HDR_BASE = MAP_BASE + MAP_HDR_OFFSET;
  localparam longint LATENCY_TARGET = 768000;
  localparam real XFORM_TARGET = 0.80;
  localparam real DOPPLER_TARGET = 0.45;
  localparam real PN_TOLERANCE_DB = 0.5;
  localparam int NUM_TARGETS = 3;
  localparam int NOISE_GUARD = 8;
  localparam int PEAK_RADIUS = 1;
  localparam int STATUS_POLL_CYCLES = 200;
  localparam int REPORT_LIMIT = 8;
  localparam longint LATENCY_SLACK = 8;
  localparam logic [31:0] FLAG_VALID = 32'h1;
  localparam logic [31:0] FLAG_ABORTED = 32'h2;
  localparam logic [31:0] FLAG_AXI_ERROR = 32'h4;
  localparam logic [31:0] FLAG_HEADERS_ONLY = 32'h8;
  localparam logic [31:0] FLAG_OVERFLOW = 32'h10;

  // Channel map and time stamps
  localparam logic [ADDR_W-1:0] CHMAP_BASE = 40'h00_C000_0000;
  localparam logic [ADDR_W-1:0] CHMAP_CTX_STRIDE = 40'h00_0020_0000;
  localparam logic [ADDR_W-1:0] CHMAP_HDR_BASE = CHMAP_BASE + 40'h00_0060_0000;
  localparam int CHMAP_HDR_BYTES = 64;
  localparam logic [31:0] CHMAP_MAGIC = 32'h4D43_484C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CHAN_BASE_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CHAN_BASE_HI = 12'h04C;
  localparam logic [31:0] CFG_CHAN_EN = 32'h0001_0000;
  localparam logic [31:0] ID_EXPECTED = 32'h4C48_0110;
  localparam int CHAN_MANTISSA_MIN = 1024;
  localparam int CHAN_E_ZERO = -128;

  // Detector settings after reset
  localparam lh_cfar_cfg_t CFAR_RESET = '{
      os_mode: 1'b0,
      k: CFAR_K_RESET,
      guard_r: 2'd2,
      train_r: 3'd4,
      guard_d: 3'd4,
      train_d: 4'd8,
      alpha_r: ALPHA_R_RESET,
      alpha_d: ALPHA_D_RESET,
      min_range: 8'd0,
      max_range: 8'd255,
      det_cap: DET_CAP_RESET
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  string test_label;
  string outdir;

  always #1.6276ns clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Time base, free running through resets. It starts close enough to a
  // carry that the high word changes during a test, and it always equals
  // time_origin + cycle.
  logic [63:0] time_origin;
  logic [63:0] time_base;
  initial begin
    time_origin = {$urandom, 32'hFFFF_FFFF - 32'($urandom_range(2_000_000, 200_000))};
    time_base   = time_origin;
  end
  always @(posedge clk) time_base <= time_base + 1;

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Radio and receive ports
  logic [NUM_CH-1:0] radio_tvalid;
  logic [NUM_CH-1:0][63:0] radio_tdata;
  logic [NUM_CH-1:0] radio_tready;
  logic tx_marker;

  logic [NUM_CH-1:0] rx_tvalid;
  logic [NUM_CH-1:0][63:0] rx_tdata;
  logic [NUM_CH-1:0] rx_tready;

  lh_radio u_radio (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_tvalid   (radio_tvalid),
      .o_tdata    (radio_tdata),
      .i_tready   (radio_tready),
      .o_tx_marker(tx_marker)
  );

  // Two mappers share the reference port. The second one takes over between
  // packets, so the first can keep sending stale frames into a port nobody reads.
  logic map_a_tvalid;
  logic map_a_tready;
  logic [31:0] map_a_tdata;
  logic map_a_tlast;
  logic map_a_tuser;
  logic map_b_tvalid;
  logic map_b_tready;
  logic [31:0] map_b_tdata;
  logic map_b_tlast;
  logic map_b_tuser;

  lh_mapper u_mapper_a (
      .i_clk      (clk),
      .i_tx_marker(tx_marker),
      .o_tvalid   (map_a_tvalid),
      .i_tready   (map_a_tready),
      .o_tdata    (map_a_tdata),
      .o_tlast    (map_a_tlast),
      .o_tuser    (map_a_tuser)
  );

  lh_mapper u_mapper_b (
      .i_clk      (clk),
      .i_tx_marker(tx_marker),
      .o_tvalid   (map_b_tvalid),
      .i_tready   (map_b_tready),
      .o_tdata    (map_b_tdata),
      .o_tlast    (map_b_tlast),
      .o_tuser    (map_b_tuser)
  );

  logic ref_tvalid;
  logic ref_tready;
  logic [31:0] ref_tdata;
  logic ref_tlast;
  logic ref_tuser;

  // Source selection and single-beat injection
  logic use_mapper_b = 1'b0;
  bit switch_request = 1'b0;
  bit inject_arm = 1'b0;
  logic [NUM_CH-1:0] inject_rx = '0;
  logic inject_ref = 1'b0;
  logic [63:0] inject_rx_data = 64'h0123_4567_89AB_CDEF;
  logic [31:0] inject_ref_data = 32'h1041_1041;
  longint inject_rx_cycle[NUM_CH];
  longint inject_ref_cycle;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      rx_tvalid[c] = inject_rx[c] ? 1'b1 : radio_tvalid[c];
      rx_tdata[c] = inject_rx[c] ? inject_rx_data : radio_tdata[c];
      radio_tready[c] = inject_rx[c] ? 1'b0 : rx_tready[c];
    end
    if (inject_ref) begin
      ref_tvalid = 1'b1;
      ref_tdata  = inject_ref_data;
      ref_tlast  = 1'b1;
      ref_tuser  = 1'b0;
    end else if (use_mapper_b) begin
      ref_tvalid = map_b_tvalid;
      ref_tdata  = map_b_tdata;
      ref_tlast  = map_b_tlast;
      ref_tuser  = map_b_tuser;
    end else begin
      ref_tvalid = map_a_tvalid;
      ref_tdata  = map_a_tdata;
      ref_tlast  = map_a_tlast;
      ref_tuser  = map_a_tuser;
    end
    map_a_tready = !inject_ref && !use_mapper_b && ref_tready;
    map_b_tready = !inject_ref && use_mapper_b && ref_tready;
  end

  // Mapper B takes over after a packet of A ends or while A is silent. An armed
  // injection offers one beat on every stream from the next edge on.
  always @(posedge clk) begin
    if (inject_arm) begin
      inject_arm = 1'b0;
      inject_rx  <= '1;
      inject_ref <= 1'b1;
    end
    if (switch_request && !use_mapper_b) begin
      if (!map_a_tvalid || (map_a_tvalid && map_a_tready && map_a_tlast)) use_mapper_b <= 1'b1;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (inject_rx[c] && rx_tready[c]) begin
        inject_rx[c] <= 1'b0;
        inject_rx_cycle[c] = cycle;
      end
    end
    if (inject_ref && ref_tready) begin
      inject_ref <= 1'b0;
      inject_ref_cycle = cycle;
    end
  end

  // Memory
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  lh_axi_mem #(
      .LAT_MIN(4),
      .LAT_MAX(60),
      .AW_READY_PCT(70),
      .W_READY_PCT(80),
      .AR_READY_PCT(70),
      .B_VALID_PCT(80),
      .R_VALID_PCT(85),
      .REORDER(1'b1)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast)
  );

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // A test can drive the APB port cycle by cycle in the host's direct mode
  lh_apb_host u_apb (
      .i_clk    (clk),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_prdata (apb_prdata),
      .i_pready (apb_pready),
      .i_pslverr(apb_pslverr)
  );

  lh_isac #(
      .CFAR_EN      (CFAR_EN),
      .MAP_EXPORT_EN(MAP_EXPORT_EN)
  ) dut (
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
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  // Pairing handshake between the scheduler and the divider, for failure reports.
  // It reads internal nets, so the netlist build leaves it out.
`ifndef LH_GATE
  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end
  // Printed at the falling edge, so a line shows what the next rising edge samples
  always @(negedge clk) begin
    if (rst_n && cycle >= trace_from && cycle <= trace_to)
      $display(
          "cycle %0d: need %0b frame %0d symbol %0d, ref_ready %0b ref_lost %0b ref_take %0b, sym_valid %0b sym_ready %0b",
          cycle,
          dut.need_valid,
          dut.need_frame,
          dut.need_sym,
          dut.ref_ready,
          dut.ref_lost,
          dut.ref_take,
          dut.sym_valid,
          dut.sym_ready
      );
  end
`endif

  // Expected frame
  class frame_rec;
    int seq;
    int num_symbols;
    int first_symbol;
    int range_start;
    bit expect_map = 1'b1;
    bit compare_cells = 1'b1;
    int header_dropped = -1;
    logic [31:0] expect_flags = 32'h1;
    int expect_dropped = 0;
    bit any_dropped = 1'b0;
    bit dump = 1'b0;
    lh_scene scene;
    lh_tlm tlm;
    longint marker_cycle = -1;
    bit checked = 1'b0;
    int ctx = -1;
    longint latency_clocks = -1;
    longint header_cycle = -1;
    int check_targets[$] = '{0, 1, 2};
    real unfiltered[int];
    bit latency_target = 1'b1;

    // Detection list
    lh_cfar_cfg_t cfar = CFAR_RESET;
    lh_cfar_model::det_t list_expected[$];
    bit watched = 1'b0;
    longint first_channel_cycle = -1;
    longint last_beat = -1;
    longint channel_cycle[NUM_CH] = '{default: -1};
    bit list_vs_tlm = 1'b0;
    bit map_done = 1'b0;
    bit list_done = 1'b0;
    longint list_cycle = -1;
    longint last_sample_cycle = -1;
    logic [15:0][31:0] map_words;
    logic [15:0][31:0] list_words;
    logic [15:0][31:0] list_opening;
    logic [AXI_DATA_W-1:0] list_entries[int];
    logic [31:0] dut_cells[];
    int entries_found = -1;
    logic [AXI_DATA_W-1:0] failed_rows[int];
    bit trailing_drops = 1'b0;

    // Channel map and time stamp
    bit chan_en = 1'b0;
    bit chan_done = 1'b0;
    logic [15:0][31:0] map_opening;
    logic [15:0][31:0] chan_words;
    logic [15:0][31:0] chan_opening;
    logic [AXI_DATA_W-1:0] chan_failed[int];
    int chan_row_words = -1;
    longint first_beat = -1;
  endclass

  // One write burst as seen on the port, with its data
  class wr_burst;
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    int len;
    longint aw_cycle;
    longint b_cycle;
    logic [1:0] resp;
    logic [AXI_DATA_W-1:0] data[$];
    int rows_pending;
  endclass

  // A map or list header written with VALID set
  class header_event;
    bit is_list;
    bit is_chan;
    int ctx;
    logic [15:0][31:0] words;
    logic [15:0][31:0] opening;
    int row_words;
    logic [AXI_DATA_W-1:0] entries[int];
    logic [AXI_DATA_W-1:0] failed_rows[int];
    longint b_cycle;
  endclass

  frame_rec frames[$];

  // Model settings that the next planned frames share with the block
  bit model_clutter = 1'b0;
  bit model_coef_en = 1'b0;
  bit model_win_en = 1'b0;
  int unsigned model_coef[FFT_N];
  int unsigned model_window[M_MAX];
  int unsigned model_scale[int];
  int model_targets[$] = '{0, 1, 2};
  int model_drops[$];
  int model_bad_levels[$];
  int model_bad_bin = 300;
  lh_cfar_cfg_t model_cfar = CFAR_RESET;
  bit model_list_vs_tlm = 1'b0;
  bit model_chan_en = 1'b0;
  mailbox #(header_event) header_events = new();

  // Region bookkeeping per context, from the headers as written
  typedef enum int {
    CTX_CLOSED,
    CTX_OPEN
  } ctx_state_e;

  ctx_state_e ctx_state[NUM_CTX];
  int ctx_symbols[NUM_CTX];
  int ctx_rows_pending[NUM_CTX];
  bit ctx_row_written[NUM_CTX][int];
  logic [AXI_DATA_W-1:0] ctx_row_failed[NUM_CTX][int];
  logic [15:0][31:0] ctx_header[NUM_CTX];
  logic [15:0][31:0] ctx_opening[NUM_CTX];

  // Channel map bookkeeping per context
  ctx_state_e chan_state[NUM_CTX];
  int chan_symbols[NUM_CTX];
  int chan_rows_pending[NUM_CTX];
  bit chan_row_written[NUM_CTX][int];
  logic [AXI_DATA_W-1:0] chan_row_failed[NUM_CTX][int];
  logic [15:0][31:0] chan_header[NUM_CTX];
  logic [15:0][31:0] chan_opening[NUM_CTX];
  int chan_row_writes = 0;
  int stamps_checked = 0;
  int stamps_unwatched = 0;

  // List bookkeeping per context, from the list writes as seen on the bus
  ctx_state_e list_state[NUM_CTX];
  int list_pending[NUM_CTX];
  int list_next_entry[NUM_CTX];
  int list_cap[NUM_CTX];
  logic [15:0][31:0] list_header[NUM_CTX];
  logic [15:0][31:0] list_opening[NUM_CTX];
  logic [AXI_DATA_W-1:0] list_entries[NUM_CTX][int];
  int list_writes = 0;
  logic [NUM_CTX-1:0] live_mask = '0;
  logic [31:0] status_word = '0;
  longint status_cycle = -1;
  bit poll_enable = 1'b0;
  bit poll_busy = 1'b0;

  wr_burst aw_waiting[$];
  logic [AXI_DATA_W:0] w_early[$];
  wr_burst b_waiting[4][$];
  bit rd_error[4][$];
  int monitor_axi_errors = 0;
  int tile_writes = 0;
  int row_writes = 0;
  int tile_reads = 0;

  // Every task here and in the test files carries no_inline_task, and a new
  // one should too. Inlined at each call, the tasks made the test selection
  // one coroutine of 156,000 lines of C++, slow to build and eight to ten
  // times slower to run. Verilator reports their use of module variables as
  // IMPURE, which the build turns off.

  // Register access
  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit expect_error = 0);  /*verilator no_inline_task*/
    logic slverr;
    u_apb.write(addr, data, slverr);
    if (slverr != expect_error)
      fail($sformatf(
           "APB write %h = %h: PSLVERR %0b, expected %0b", addr, data, slverr, expect_error));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);  /*verilator no_inline_task*/
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("APB read %h: PSLVERR", addr));
  endtask

  task automatic reg_read64(logic [APB_ADDR_W-1:0] addr, output longint value);  /*verilator no_inline_task*/
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 12'h4, high);
    value = longint'({high, low});
  endtask

  // STATUS poller, which also keeps the live-context mask for the region check
  initial begin
    logic [31:0] data;
    logic slverr;
    forever begin
      repeat (STATUS_POLL_CYCLES) @(posedge clk);
      if (poll_enable && rst_n) begin
        poll_busy = 1'b1;
        u_apb.read(REG_STATUS, data, slverr);
        poll_busy = 1'b0;
        if (slverr) fail("STATUS read got PSLVERR");
        status_word = data;
        status_cycle = cycle;
        live_mask = data[STATUS_CTX_LIVE_LSB+:NUM_CTX];
      end
    end
  end

  task automatic pause_poller();  /*verilator no_inline_task*/
    poll_enable = 1'b0;
    while (poll_busy) @(posedge clk);
  endtask

  // Wait for a fresh STATUS with the bits under mask equal to value
  task automatic wait_status(logic [31:0] mask, logic [31:0] value, longint limit, string what);  /*verilator no_inline_task*/
    longint since;
    since = cycle;
    poll_enable = 1'b1;
    do begin
      @(posedge clk);
      if (cycle - since > limit) begin
        fail($sformatf(
             "timeout after %0d cycles waiting for %s (STATUS %h)", limit, what, status_word));
        $fatal(1, "TEST FAILED: %0d errors", errors);
      end
    end while (status_cycle <= since || (status_word & mask) != value);
  endtask

  // Address classes
  function automatic int ct_context(logic [ADDR_W-1:0] addr);
    if (addr < CT_BASE || addr >= CT_BASE + CT_REGION) return -1;
    return int'((addr - CT_BASE) / CT_CTX_STRIDE);
  endfunction

  function automatic int header_context(logic [ADDR_W-1:0] addr);
    if (addr < MAP_HDR_BASE || addr >= MAP_HDR_BASE + 40'(NUM_CTX * MAP_HDR_BYTES)) return -1;
    return int'((addr - MAP_HDR_BASE) / 40'(MAP_HDR_BYTES));
  endfunction

  function automatic int row_context(logic [ADDR_W-1:0] addr);
    if (addr < MAP_BASE || addr >= MAP_BASE + 40'(NUM_CTX) * MAP_CTX_STRIDE) return -1;
    return int'((addr - MAP_BASE) / MAP_CTX_STRIDE);
  endfunction

  function automatic int list_context(logic [ADDR_W-1:0] addr);
    if (addr < LIST_BASE || addr >= LIST_BASE + 40'(NUM_CTX) * LIST_CTX_STRIDE) return -1;
    return int'((addr - LIST_BASE) / LIST_CTX_STRIDE);
  endfunction

  function automatic int chan_header_context(logic [ADDR_W-1:0] addr);
    if (addr < CHMAP_HDR_BASE || addr >= CHMAP_HDR_BASE + 40'(NUM_CTX * CHMAP_HDR_BYTES)) return -1;
    return int'((addr - CHMAP_HDR_BASE) / 40'(CHMAP_HDR_BYTES));
  endfunction

  function automatic int chan_row_context(logic [ADDR_W-1:0] addr);
    if (addr < CHMAP_BASE || addr >= CHMAP_BASE + 40'(NUM_CTX) * CHMAP_CTX_STRIDE) return -1;
    return int'((addr - CHMAP_BASE) / CHMAP_CTX_STRIDE);
  endfunction

  function automatic logic [ADDR_W-1:0] list_region(int ctx);
    return LIST_BASE + 40'(ctx) * LIST_CTX_STRIDE;
  endfunction

  function automatic logic [ADDR_W-1:0] map_header_addr(int ctx);
    return MAP_HDR_BASE + 40'(ctx * MAP_HDR_BYTES);
  endfunction

  function automatic logic [ADDR_W-1:0] chan_header_addr(int ctx);
    return CHMAP_HDR_BASE + 40'(ctx * CHMAP_HDR_BYTES);
  endfunction

  function automatic logic [ADDR_W-1:0] burst_end(logic [ADDR_W-1:0] addr, int len);
    return addr + 40'(16 * len + 15);
  endfunction

  // Channel map writes: headers anywhere, rows only between the headers
  function automatic void check_chan_aw(wr_burst b, logic [ADDR_W-1:0] last);
    int ctx;
    if (!MAP_EXPORT_EN) fail($sformatf("channel map write %h in a build without the map export", b.addr));
    ctx = chan_header_context(b.addr);
    if (ctx >= 0) begin
      if (chan_header_context(last) != ctx)
        fail($sformatf("channel map header write %h len %0d crosses a context", b.addr, b.len));
      b.rows_pending = chan_rows_pending[ctx];
      return;
    end
    ctx = chan_row_context(b.addr);
    chan_row_writes++;
    if (chan_row_context(last) != ctx)
      fail($sformatf("channel map write %h len %0d outside the region", b.addr, b.len));
    else if (chan_state[ctx] != CTX_OPEN)
      fail($sformatf(
           "channel map row write %h to context %0d before its opening header response", b.addr, ctx
           ));
    else if (last >= CHMAP_BASE + 40'(ctx) * CHMAP_CTX_STRIDE +
             40'(NUM_CH * RANGE_BINS * 4 * chan_symbols[ctx]))
      fail($sformatf(
           "channel map row write %h beyond %0d rows of %0d cells",
           b.addr,
           NUM_CH * RANGE_BINS,
           chan_symbols[ctx]
           ));
    else chan_rows_pending[ctx]++;
  endfunction

  // Address checks when a burst is accepted
  function automatic void check_aw(wr_burst b);
    int ctx;
    logic [ADDR_W-1:0] last;
    last = burst_end(b.addr, b.len);
    case (b.id)
      AXI_ID_TILE_WR: begin
        ctx = ct_context(b.addr);
        tile_writes++;
        if (ctx < 0 || ct_context(last) != ctx)
          fail($sformatf("tile write %h len %0d outside the corner-turn regions", b.addr, b.len));
        else if (!live_mask[ctx] && status_cycle >= 0)
          fail($sformatf("tile write %h to context %0d, which is not live", b.addr, ctx));
        if (b.len != 15) fail($sformatf("tile write %h of %0d beats, not 16", b.addr, b.len + 1));
      end
      AXI_ID_MAP: begin
        if (!MAP_EXPORT_EN)
          fail($sformatf("map write %h in a build without the map export", b.addr));
        ctx = header_context(b.addr);
        if (chan_header_context(b.addr) >= 0 || chan_row_context(b.addr) >= 0)
          check_chan_aw(b, last);
        else if (ctx >= 0) begin
          if (header_context(last) != ctx)
            fail($sformatf("map header write %h len %0d crosses a context", b.addr, b.len));
          b.rows_pending = ctx_rows_pending[ctx];
        end else begin
          ctx = row_context(b.addr);
          row_writes++;
          if (ctx < 0 || row_context(last) != ctx)
            fail($sformatf("map write %h len %0d outside the map region", b.addr, b.len));
          else if (ctx_state[ctx] != CTX_OPEN)
            fail($sformatf(
                 "map row write %h to context %0d before its first header response", b.addr, ctx));
          else if (last >= MAP_BASE + 40'(ctx) * MAP_CTX_STRIDE + 40'(RANGE_BINS * 4 * ctx_symbols[ctx]))
            fail($sformatf(
                 "map row write %h beyond %0d rows of %0d cells",
                 b.addr,
                 RANGE_BINS,
                 ctx_symbols[ctx]
                 ));
          else ctx_rows_pending[ctx]++;
        end
      end
      AXI_ID_LIST: begin
        list_writes++;
        if (!CFAR_EN) fail($sformatf("list write %h in a build without the detector", b.addr));
        ctx = list_context(b.addr);
        if (ctx < 0 || list_context(last) != ctx)
          fail($sformatf("list write %h len %0d outside the list regions", b.addr, b.len));
        else if (b.addr < list_region(ctx) + 40'(LIST_HDR_BYTES)) begin
          if (last >= list_region(ctx) + 40'(LIST_HDR_BYTES))
            fail($sformatf("list header write %h len %0d runs into the entries", b.addr, b.len));
          b.rows_pending = list_pending[ctx];
        end else begin
          if (list_state[ctx] != CTX_OPEN)
            fail(
                $sformatf(
                "list entry write %h to context %0d before its opening header response", b.addr, ctx
                ));
          if (b.addr != list_region(
                  ctx
              ) + 40'(LIST_HDR_BYTES + LIST_ENTRY_BYTES * list_next_entry[ctx]))
            fail($sformatf(
                 "list entry write %h out of order, entry %0d is next", b.addr, list_next_entry[ctx]
                 ));
          if (last >= list_region(ctx) + 40'(LIST_HDR_BYTES + LIST_ENTRY_BYTES * list_cap[ctx]))
            fail($sformatf(
                 "list entry write %h len %0d past DET_CAP %0d", b.addr, b.len, list_cap[ctx]));
          if (b.len > 15 || b.addr[ADDR_W-1:12] != last[ADDR_W-1:12])
            fail($sformatf("list entry burst %h of %0d beats", b.addr, b.len + 1));
          list_next_entry[ctx] += b.len + 1;
          list_pending[ctx]++;
        end
      end
      default: fail($sformatf("write burst with ID %0d at %h", b.id, b.addr));
    endcase
  endfunction

  // List headers and entries when their write response arrives
  function automatic void list_write_done(wr_burst b);
    int ctx;
    int word;
    int first_word;
    int entry;
    header_event event_data;
    frame_rec f;

    ctx = list_context(b.addr);
    if (ctx < 0) return;
    if (b.addr >= list_region(ctx) + 40'(LIST_HDR_BYTES)) begin
      if (list_pending[ctx] > 0) list_pending[ctx]--;
      entry = int'((b.addr - list_region(ctx) - 40'(LIST_HDR_BYTES)) / 40'(LIST_ENTRY_BYTES));
      for (int beat = 0; beat <= b.len; beat++) list_entries[ctx][entry+beat] = b.data[beat];
      return;
    end

    first_word = int'((b.addr - list_region(ctx)) / 4);
    for (int beat = 0; beat <= b.len; beat++)
    for (int lane = 0; lane < 4; lane++) begin
      word = first_word + 4 * beat + lane;
      if (word < 16) list_header[ctx][word] = b.data[beat][32*lane+:32];
    end
    if (first_word > 3 || first_word + 4 * (b.len + 1) <= 3) return;

    // Opening header: entries may follow its response
    if (!list_header[ctx][3][0]) begin
      if (list_state[ctx] == CTX_OPEN)
        fail($sformatf("context %0d: second opening list header without a final one", ctx));
      list_state[ctx] = CTX_OPEN;
      list_opening[ctx] = list_header[ctx];
      list_next_entry[ctx] = 0;
      list_entries[ctx].delete();
      f = find_frame(int'(list_header[ctx][1]));
      list_cap[ctx] = f != null ? int'(f.cfar.det_cap) : int'(list_header[ctx][4]);
      return;
    end

    if (list_state[ctx] != CTX_OPEN)
      fail($sformatf("context %0d: final list header without an opening one", ctx));
    if (b.rows_pending != 0)
      fail($sformatf(
           "context %0d: final list header sent with %0d entry bursts unanswered",
           ctx,
           b.rows_pending
           ));
    list_state[ctx] = CTX_CLOSED;
    event_data = new();
    event_data.is_list = 1'b1;
    event_data.ctx = ctx;
    event_data.words = list_header[ctx];
    event_data.opening = list_opening[ctx];
    event_data.row_words = list_next_entry[ctx];
    event_data.entries = list_entries[ctx];
    event_data.b_cycle = b.b_cycle;
    void'(header_events.try_put(event_data));
  endfunction

  // Channel map headers and rows when their write response arrives
  function automatic void chan_write_done(wr_burst b);
    int ctx;
    int word;
    int first_word;
    header_event event_data;

    ctx = chan_header_context(b.addr);
    if (ctx < 0) begin
      ctx = chan_row_context(b.addr);
      if (chan_rows_pending[ctx] > 0) chan_rows_pending[ctx]--;
      word = int'((b.addr - CHMAP_BASE - 40'(ctx) * CHMAP_CTX_STRIDE) / 16);
      for (int beat = 0; beat <= b.len; beat++)
      if (b.resp == AXI_RESP_OKAY) chan_row_written[ctx][word+beat] = 1'b1;
      else chan_row_failed[ctx][word+beat] = b.data[beat];
      return;
    end

    first_word = int'((b.addr - chan_header_addr(ctx)) / 4);
    for (int beat = 0; beat <= b.len; beat++)
    for (int lane = 0; lane < 4; lane++) begin
      word = first_word + 4 * beat + lane;
      if (word < 16) chan_header[ctx][word] = b.data[beat][32*lane+:32];
    end
    if (first_word > 4 || first_word + 4 * (b.len + 1) <= 4) return;

    if (!chan_header[ctx][4][0]) begin
      if (chan_state[ctx] == CTX_OPEN)
        fail($sformatf("context %0d: second opening channel map header without a final one", ctx));
      chan_state[ctx]   = CTX_OPEN;
      chan_opening[ctx] = chan_header[ctx];
      chan_symbols[ctx] = int'(chan_header[ctx][2]);
      chan_row_written[ctx].delete();
      chan_row_failed[ctx].delete();
      if (!(chan_symbols[ctx] inside {128, 256, 512}))
        fail($sformatf(
             "context %0d: opening channel map header gives M = %0d", ctx, chan_symbols[ctx]));
      return;
    end

    if (chan_state[ctx] != CTX_OPEN)
      fail($sformatf("context %0d: final channel map header without an opening one", ctx));
    if (b.rows_pending != 0)
      fail($sformatf(
           "context %0d: final channel map header sent with %0d row bursts unanswered",
           ctx,
           b.rows_pending
           ));
    chan_state[ctx] = CTX_CLOSED;
    event_data = new();
    event_data.is_chan = 1'b1;
    event_data.ctx = ctx;
    event_data.words = chan_header[ctx];
    event_data.opening = chan_opening[ctx];
    event_data.row_words = chan_row_written[ctx].num();
    event_data.failed_rows = chan_row_failed[ctx];
    event_data.b_cycle = b.b_cycle;
    void'(header_events.try_put(event_data));
  endfunction

  // Header and row bookkeeping when a write response arrives
  function automatic void write_done(wr_burst b);
    int ctx;
    int word;
    int first_word;
    header_event event_data;

    if (b.resp != AXI_RESP_OKAY) monitor_axi_errors++;
    if (b.id == AXI_ID_LIST) list_write_done(b);
    if (b.id != AXI_ID_MAP) return;
    if (chan_header_context(b.addr) >= 0 || chan_row_context(b.addr) >= 0) begin
      chan_write_done(b);
      return;
    end

    ctx = header_context(b.addr);
    if (ctx < 0) begin
      ctx = row_context(b.addr);
      if (ctx < 0) return;
      if (ctx_rows_pending[ctx] > 0) ctx_rows_pending[ctx]--;
      word = int'((b.addr - MAP_BASE - 40'(ctx) * MAP_CTX_STRIDE) / 16);
      // Failed rows keep the data as sent, which the map and list checks use
      for (int beat = 0; beat <= b.len; beat++)
      if (b.resp == AXI_RESP_OKAY) ctx_row_written[ctx][word+beat] = 1'b1;
      else ctx_row_failed[ctx][word+beat] = b.data[beat];
      return;
    end

    first_word = int'((b.addr - map_header_addr(ctx)) / 4);
    for (int beat = 0; beat <= b.len; beat++)
    for (int lane = 0; lane < 4; lane++) begin
      word = first_word + 4 * beat + lane;
      if (word < 16) ctx_header[ctx][word] = b.data[beat][32*lane+:32];
    end
    if (first_word > 4 || first_word + 4 * (b.len + 1) <= 4) return;

    if (!ctx_header[ctx][4][0]) begin
      if (ctx_state[ctx] == CTX_OPEN)
        fail($sformatf("context %0d: second first header without a final one", ctx));
      ctx_state[ctx]   = CTX_OPEN;
      ctx_opening[ctx] = ctx_header[ctx];
      ctx_symbols[ctx] = int'(ctx_header[ctx][2]);
      ctx_row_written[ctx].delete();
      ctx_row_failed[ctx].delete();
      if (!(ctx_symbols[ctx] inside {128, 256, 512}))
        fail($sformatf("context %0d: first header gives M = %0d", ctx, ctx_symbols[ctx]));
      return;
    end

    if (ctx_state[ctx] != CTX_OPEN)
      fail($sformatf("context %0d: final header without a first header", ctx));
    if (b.rows_pending != 0)
      fail($sformatf(
           "context %0d: final header sent with %0d row bursts unanswered", ctx, b.rows_pending));
    ctx_state[ctx] = CTX_CLOSED;
    event_data = new();
    event_data.ctx = ctx;
    event_data.words = ctx_header[ctx];
    event_data.opening = ctx_opening[ctx];
    event_data.row_words = ctx_row_written[ctx].num();
    event_data.failed_rows = ctx_row_failed[ctx];
    event_data.b_cycle = b.b_cycle;
    void'(header_events.try_put(event_data));
  endfunction

  function automatic void monitor_reset();
    aw_waiting.delete();
    w_early.delete();
    for (int id = 0; id < 4; id++) begin
      b_waiting[id].delete();
      rd_error[id].delete();
    end
    for (int k = 0; k < NUM_CTX; k++) begin
      ctx_state[k] = CTX_CLOSED;
      ctx_rows_pending[k] = 0;
      ctx_row_written[k].delete();
      ctx_row_failed[k].delete();
      chan_state[k] = CTX_CLOSED;
      chan_rows_pending[k] = 0;
      chan_row_written[k].delete();
      chan_row_failed[k].delete();
      list_state[k] = CTX_CLOSED;
      list_pending[k] = 0;
      list_next_entry[k] = 0;
      list_cap[k] = 0;
      list_entries[k].delete();
    end
  endfunction

  initial monitor_reset();

  // Write and read channel monitor. W beats pair with AW in order, and B with
  // the oldest complete burst of its ID.
  always @(posedge clk) begin
    if (!rst_n) monitor_reset();
    else begin
      if (axi_awvalid && axi_awready) begin
        wr_burst b;
        b = new();
        b.id = axi_awid;
        b.addr = axi_awaddr;
        b.len = int'(axi_awlen);
        b.aw_cycle = cycle;
        b.rows_pending = 0;
        check_aw(b);
        aw_waiting.push_back(b);
      end
      if (axi_wvalid && axi_wready) w_early.push_back({axi_wlast, axi_wdata});
      while (aw_waiting.size() > 0 && w_early.size() > 0) begin
        logic [AXI_DATA_W:0] beat;
        beat = w_early.pop_front();
        aw_waiting[0].data.push_back(beat[AXI_DATA_W-1:0]);
        if (beat[AXI_DATA_W] != (aw_waiting[0].data.size() == aw_waiting[0].len + 1))
          fail($sformatf(
               "WLAST wrong on beat %0d of the burst at %h",
               aw_waiting[0].data.size(),
               aw_waiting[0].addr
               ));
        if (aw_waiting[0].data.size() == aw_waiting[0].len + 1) begin
          wr_burst done;
          done = aw_waiting.pop_front();
          b_waiting[done.id].push_back(done);
        end
      end
      if (axi_bvalid && axi_bready) begin
        if (b_waiting[axi_bid].size() == 0)
          fail($sformatf("B response with ID %0d and no complete burst", axi_bid));
        else begin
          wr_burst done;
          done = b_waiting[axi_bid].pop_front();
          done.resp = axi_bresp;
          done.b_cycle = cycle;
          write_done(done);
        end
      end

      if (axi_arvalid && axi_arready) begin
        tile_reads++;
        if (axi_arid != AXI_ID_TILE_RD) fail($sformatf("read burst with ID %0d", axi_arid));
        if (ct_context(
                axi_araddr
            ) < 0 || ct_context(
                axi_araddr
            ) != ct_context(
                burst_end(axi_araddr, int'(axi_arlen))
            ))
          fail($sformatf("read %h len %0d outside a corner-turn region", axi_araddr, axi_arlen));
        rd_error[axi_arid].push_back(1'b0);
      end
      if (axi_rvalid && axi_rready) begin
        if (rd_error[axi_rid].size() == 0)
          fail($sformatf("R beat with ID %0d unrequested", axi_rid));
        else begin
          if (axi_rresp != AXI_RESP_OKAY) rd_error[axi_rid][0] = 1'b1;
          if (axi_rlast && rd_error[axi_rid].pop_front()) monitor_axi_errors++;
        end
      end
    end
  end

  // Receive beats accepted per channel since reset. Beat n of every channel is
  // one sampling instant, and the marker beat is the first beat accepted on
  // channel 0 in or after the marker cycle.
  longint rx_beats[NUM_CH] = '{default: 0};
  longint marker_beat = -1;
  int marker_beats_seen = 0;
  bit marker_armed = 1'b0;
  frame_rec sample_watch[$];
  longint ch0_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_beats = '{default: 0};
      ch0_cycle.delete();
      marker_armed = 1'b0;
      sample_watch.delete();
    end else begin
      if (tx_marker) marker_armed = 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (!(rx_tvalid[c] && rx_tready[c])) continue;
        if (c == 0) ch0_cycle.push_back(cycle);
        if (c == 0 && marker_armed) begin
          marker_beat = rx_beats[0];
          marker_beats_seen++;
          marker_armed = 1'b0;
        end
        foreach (sample_watch[i])
        if (sample_watch[i].last_beat == rx_beats[c]) sample_watch[i].channel_cycle[c] = cycle;
        rx_beats[c]++;
      end

      // A frame's last sample is accepted once every channel has taken it
      for (int i = sample_watch.size() - 1; i >= 0; i--) begin
        frame_rec f;
        longint   first;
        longint   last;
        f = sample_watch[i];
        first = f.channel_cycle[0];
        last = f.channel_cycle[0];
        for (int c = 1; c < NUM_CH; c++) begin
          if (f.channel_cycle[c] < first) first = f.channel_cycle[c];
          if (f.channel_cycle[c] > last) last = f.channel_cycle[c];
        end
        if (first < 0) continue;
        f.first_channel_cycle = first;
        f.last_sample_cycle   = last;
        sample_watch.delete(i);
      end
    end
  end

  function automatic void watch_last_samples(frame_rec planned[$]);
    int last;
    foreach (planned[i]) begin
      last = planned[i].first_symbol + planned[i].num_symbols - 1;
      planned[i].last_beat = marker_beat + (longint'(planned[i].scene.marker_offset) +
          planned[i].scene.symbol_start(last) +
          longint'(planned[i].scene.cp_length(last) + FFT_N - 1)) / 2;
      planned[i].first_beat = marker_beat + (longint'(planned[i].scene.marker_offset) +
          planned[i].scene.symbol_start(planned[i].first_symbol)) / 2;
      planned[i].watched = 1'b1;
      sample_watch.push_back(planned[i]);
    end
  endfunction

  // Model channel spectra as little-endian binary64 pairs, for check_map.py
  function automatic void dump_channels(frame_rec f, string path);
    int fd;
    logic [63:0] bits;
    fd = $fopen(path, "wb");
    foreach (f.tlm.chan_re[i]) begin
      bits = $realtobits(f.tlm.chan_re[i]);
      $fwrite(fd, "%u%u", bits[31:0], bits[63:32]);
      bits = $realtobits(f.tlm.chan_im[i]);
      $fwrite(fd, "%u%u", bits[31:0], bits[63:32]);
    end
    $fclose(fd);
  endfunction

  // Time stamp of a frame: the time base in the cycle channel 0 took the beat
  // with the frame's first sample. Frames planned by hand have no port watch
  // and take the stamp of their map header, so their headers still agree.
  function automatic bit frame_stamp(frame_rec f, output logic [63:0] stamp);
    stamp = '0;
    if (f.first_beat >= 0 && f.first_beat < longint'(ch0_cycle.size())) begin
      stamp = time_origin + 64'(ch0_cycle[f.first_beat]);
      return 1'b1;
    end
    if (f.map_done) stamp = {f.map_words[13], f.map_words[12]};
    else if (f.chan_done) stamp = {f.chan_words[13], f.chan_words[12]};
    else if (f.list_done) stamp = {f.list_words[13], f.list_words[12]};
    return 1'b0;
  endfunction

  function automatic void check_stamp(frame_rec f, string header, logic [15:0][31:0] words);
    logic [63:0] stamp;
    if (frame_stamp(f, stamp)) stamps_checked++;
    else stamps_unwatched++;
    if ({words[13], words[12]} != stamp)
      fail($sformatf(
           "frame %0d: %s time stamp %h, expected %h", f.seq, header, {words[13], words[12]}, stamp
           ));
  endfunction

  // Expected frames
  function automatic frame_rec plan_frame(lh_scene scene, lh_radio_synth synth, int seq,
                                          int first_symbol, int num_symbols, int range_start,
                                          bit dump);
    frame_rec f;
    int fd_samples;
    int fd_refs;
    int fd_meta;
    int cp;
    string prefix;

    f = new();
    f.seq = seq;
    f.scene = scene;
    f.first_symbol = first_symbol;
    f.num_symbols = num_symbols;
    f.range_start = range_start;
    f.dump = dump;
    f.check_targets = model_targets;
    f.cfar = model_cfar;
    f.list_vs_tlm = model_list_vs_tlm;
    f.chan_en = model_chan_en;
    f.tlm = new();
    f.tlm.keep_channels = model_chan_en;
    f.tlm.range_start = range_start;
    f.tlm.coef_en = model_coef_en;
    f.tlm.win_en = model_win_en;
    f.tlm.coef = model_coef;
    f.tlm.window = model_window;
    foreach (model_scale[code]) f.tlm.scale[code] = model_scale[code];
    f.tlm.start_frame(num_symbols);

    prefix = $sformatf("%s/%s_f%0d", outdir, test_name, seq);
    if (dump) begin
      fd_samples = $fopen({prefix, "_samples.bin"}, "wb");
      fd_refs = $fopen({prefix, "_refs.bin"}, "wb");
    end
    for (int m = 0; m < num_symbols; m++) begin
      synth.feed(f.tlm, m, first_symbol + m,
                 (first_symbol + m) inside {model_bad_levels} ? model_bad_bin : -1);
      if (dump) begin
        cp = scene.cp_length(first_symbol + m);
        for (int c = 0; c < NUM_CH; c++)
        for (int n = 0; n < FFT_N; n++)
        $fwrite(fd_samples, "%u", {synth.sample_q[c][cp+n][15:0], synth.sample_i[c][cp+n][15:0]});
        for (int k = 0; k < FFT_N; k += 2)
        $fwrite(fd_refs, "%u", {synth.references[k+1], synth.references[k]});
      end
    end

    foreach (model_drops[i]) begin
      if (model_drops[i] >= first_symbol && model_drops[i] < first_symbol + num_symbols) begin
        f.tlm.drop_symbol(model_drops[i] - first_symbol);
        f.expect_dropped++;
      end
    end

    // Stationary reflectors without clutter removal, for the vanishing check
    if (model_clutter) begin
      f.tlm.clutter_en = 1'b0;
      f.tlm.finish_frame();
      foreach (f.check_targets[i])
      f.unfiltered[f.check_targets[i]] = f.tlm.map_cell(
          scene.expected_row(
              f.check_targets[i], range_start
          ),
          scene.expected_column(
              f.check_targets[i], num_symbols)
      );
      f.tlm.clutter_en = 1'b1;
    end
    f.tlm.finish_frame();

    if (dump) begin
      $fclose(fd_samples);
      $fclose(fd_refs);
      if (f.chan_en) dump_channels(f, {prefix, "_chan_model.bin"});
      fd_meta = $fopen({prefix, "_meta.txt"}, "w");
      $fdisplay(fd_meta, "symbols %0d", num_symbols);
      $fdisplay(fd_meta, "range_start %0d", range_start);
      $fdisplay(fd_meta, "clutter_en 0");
      $fdisplay(fd_meta, "coef_en 0");
      $fdisplay(fd_meta, "win_en 0");
      if (f.chan_en) $fdisplay(fd_meta, "chan_en 1");
      $fwrite(fd_meta, "scale");
      for (int i = 0; i < NUM_SCALES; i++) $fwrite(fd_meta, " %0d", f.tlm.scale[i]);
      $fwrite(fd_meta, "\ncoef");
      for (int k = 0; k < FFT_N; k++) $fwrite(fd_meta, " 0");
      $fwrite(fd_meta, "\nwindow");
      for (int m = 0; m < M_MAX; m++) $fwrite(fd_meta, " 0");
      $fwrite(fd_meta, "\ndropped\ntargets");
      for (int p = 0; p < NUM_TARGETS; p++)
      $fwrite(
          fd_meta,
          " %0d %0d",
          scene.expected_row(
              p, range_start
          ),
          scene.expected_column(
              p, num_symbols
          )
      );
      $fwrite(fd_meta, "\n");
      $fclose(fd_meta);
    end
    return f;
  endfunction

  function automatic frame_rec find_frame(int seq);
    foreach (frames[i]) if (frames[i].seq == seq) return frames[i];
    return null;
  endfunction

  // Compare the map in memory with the model
  task automatic check_map(frame_rec f, int ctx);  /*verilator no_inline_task*/
    lh_tlm dut_map;
    logic [ADDR_W-1:0] row_base;
    logic [127:0] word;
    logic [31:0] bits;
    real value;
    real largest;
    real model_noise;
    real dut_noise;
    real model_db;
    real dut_db;
    int bad_cells;
    int target_rows[$];
    int target_columns[$];
    int model_row;
    int model_column;
    int dut_row;
    int dut_column;
    int fd;
    int m;

    m = f.num_symbols;
    dut_map = new();
    dut_map.start_frame(m);
    largest   = f.tlm.max_cell();
    bad_cells = 0;
    for (int row = 0; row < RANGE_BINS; row++) begin
      row_base = MAP_BASE + 40'(ctx) * MAP_CTX_STRIDE + 40'(row * m * 4);
      for (int d = 0; d < m; d++) begin
        if (d % 4 == 0) word = map_row_word(f, ctx, (row * m + d) / 4);
        bits = word[32*(d%4)+:32];
        value = $bitstoreal(lh_tlm::binary32_to_bits64(bits));
        dut_map.map[row*m+d] = value;
        if (!f.tlm.cell_matches(row, d, bits, largest)) begin
          if (bad_cells < REPORT_LIMIT)
            $display(
                "  frame %0d cell (%0d, %0d): %h = %g, model %g",
                f.seq,
                row,
                d,
                bits,
                value,
                f.tlm.map_cell(
                    row, d
                )
            );
          bad_cells++;
        end
      end
    end
    if (bad_cells != 0)
      fail($sformatf(
           "frame %0d: %0d of %0d cells outside the error bound", f.seq, bad_cells, RANGE_BINS * m
           ));

    // Peaks and peak-to-noise at the scene targets
    for (int p = 0; p < NUM_TARGETS; p++) begin
      target_rows.push_back(f.scene.expected_row(p, f.range_start));
      target_columns.push_back(f.scene.expected_column(p, m));
    end
    model_noise = f.tlm.noise_floor(target_rows, target_columns, NOISE_GUARD);
    dut_noise   = dut_map.noise_floor(target_rows, target_columns, NOISE_GUARD);
    foreach (f.check_targets[i]) begin
      int p;
      int row;
      int column;
      p = f.check_targets[i];
      row = f.scene.expected_row(p, f.range_start);
      column = f.scene.expected_column(p, m);

      // Clutter removal leaves nothing at Doppler 0 of a stationary reflector
      if (f.unfiltered.exists(p) && f.scene.velocity[p] == 0.0) begin
        dut_db = 10.0 * $log10(f.unfiltered[p] / dut_map.map_cell(row, column));
        $display("frame %0d reflector %0d: %.1f dB lower with clutter removal", f.seq, p, dut_db);
        if (dut_db < 20.0)
          fail($sformatf("frame %0d: stationary reflector %0d only %.1f dB lower", f.seq, p, dut_db
               ));
        continue;
      end

      f.tlm.strongest_near(row, column, PEAK_RADIUS, model_row, model_column);
      dut_map.strongest_near(row, column, PEAK_RADIUS, dut_row, dut_column);
      model_db = 10.0 * $log10(f.tlm.map_cell(model_row, model_column) / model_noise);
      dut_db   = 10.0 * $log10(dut_map.map_cell(dut_row, dut_column) / dut_noise);
      $display(
          "frame %0d reflector %0d: peak (%0d, %0d) %.3f dB over noise, model (%0d, %0d) %.3f dB",
          f.seq, p, dut_row, dut_column, dut_db, model_row, model_column, model_db);
      if (dut_row != model_row || dut_column != model_column)
        fail($sformatf(
             "frame %0d reflector %0d: peak at (%0d, %0d), model (%0d, %0d)",
             f.seq,
             p,
             dut_row,
             dut_column,
             model_row,
             model_column
             ));
      if (!(dut_db - model_db <= PN_TOLERANCE_DB && model_db - dut_db <= PN_TOLERANCE_DB))
        fail($sformatf(
             "frame %0d reflector %0d: peak-to-noise %.3f dB, model %.3f dB",
             f.seq,
             p,
             dut_db,
             model_db
             ));
    end

    if (f.dump) begin
      fd = $fopen($sformatf("%s/%s_f%0d_dut.txt", outdir, test_name, f.seq), "w");
      for (int row = 0; row < RANGE_BINS; row++) begin
        for (int d = 0; d < m; d++) $fwrite(fd, "%.9e ", dut_map.map_cell(row, d));
        $fwrite(fd, "\n");
      end
      $fclose(fd);
    end
  endtask

  // A map word as the block sent it: from memory, or from the bus where the
  // write failed, which must then have left memory as it was
  function automatic logic [127:0] map_row_word(frame_rec f, int ctx, int index);
    logic [127:0] word;
    word = u_mem.peek(64'(MAP_BASE + 40'(ctx) * MAP_CTX_STRIDE + 40'(16 * index)));
    if (!f.failed_rows.exists(index)) return word;
    if (word == f.failed_rows[index])
      fail($sformatf("frame %0d: map word %0d in memory after its write failed", f.seq, index));
    return f.failed_rows[index];
  endfunction

  // Map cells of a frame as written, the detector's input in builds with the map export
  function automatic void capture_cells(frame_rec f, int ctx);
    logic [127:0] word;
    int m;
    m = f.num_symbols;
    f.dut_cells = new[RANGE_BINS * m];
    for (int index = 0; index < RANGE_BINS * m; index += 4) begin
      word = map_row_word(f, ctx, index / 4);
      for (int lane = 0; lane < 4; lane++) f.dut_cells[index+lane] = word[32*lane+:32];
    end
  endfunction

  // Model cells rounded to binary32 at an exponent that keeps the largest
  // fixed-point cell below 2^62, for the builds that show no map
  function automatic void model_cells(frame_rec f, output logic [31:0] cells[],
                                      output logic signed [7:0] exponent);
    real largest;
    largest = f.tlm.max_cell();
    exponent = largest > 0.0 ? 8'(int'($floor(($ln(largest) / $ln(2.0) - 58.0) / 2.0)) + 1) : 8'sd0;
    cells = new[RANGE_BINS * f.num_symbols];
    foreach (cells[i]) cells[i] = lh_tlm::to_binary32(f.tlm.map[i]);
  endfunction

  function automatic real bits_value(logic [31:0] bits);
    return $bitstoreal(lh_tlm::binary32_to_bits64(bits));
  endfunction

  // A list value within the map error bound of the model, summed over the
  // cells it is made of
  function automatic bit value_matches(logic [31:0] dut, logic [31:0] model, int cells,
                                       real largest);
    real difference;
    difference = bits_value(dut) - bits_value(model);
    if (difference < 0.0) difference = -difference;
    return difference <= cells * largest / 4096.0 + bits_value(model) / 256.0;
  endfunction

  // Detector input and the model's detections in the dump format of
  // check_cfar.py, named in <test>_cfar.list for the test's POST command
  function automatic void dump_detections(frame_rec f, logic [31:0] cells[],
                                          logic signed [7:0] exponent, lh_cfar_model::det_t dets[$],
                                          string suffix);
    string path;
    int fd;
    int list_fd;
    path = $sformatf("%s/%s_f%0d%s.cfar", outdir, test_name, f.seq, suffix);
    fd   = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "lh_cfar_dump");
    $fdisplay(fd, "m %0d", f.num_symbols);
    $fdisplay(fd, "frame_exp %0d", exponent);
    $fdisplay(fd, "mode %0d", f.cfar.os_mode);
    $fdisplay(fd, "k %0d", f.cfar.k);
    $fdisplay(fd, "guard_r %0d", f.cfar.guard_r);
    $fdisplay(fd, "train_r %0d", f.cfar.train_r);
    $fdisplay(fd, "guard_d %0d", f.cfar.guard_d);
    $fdisplay(fd, "train_d %0d", f.cfar.train_d);
    $fdisplay(fd, "alpha_r %0d", f.cfar.alpha_r);
    $fdisplay(fd, "alpha_d %0d", f.cfar.alpha_d);
    $fdisplay(fd, "min_range %0d", f.cfar.min_range);
    $fdisplay(fd, "max_range %0d", f.cfar.max_range);
    $fdisplay(fd, "det_cap %0d", f.cfar.det_cap);
    for (int row = 0; row < RANGE_BINS; row++) begin
      $fwrite(fd, "row %0d", row);
      for (int d = 0; d < f.num_symbols; d++) $fwrite(fd, " %h", cells[row*f.num_symbols+d]);
      $fwrite(fd, "\n");
    end
    $fdisplay(fd, "found %0d", dets.size());
    foreach (dets[i])
    $fdisplay(
        fd,
        "det %0d %0d %h %h %h",
        dets[i].row,
        dets[i].doppler,
        dets[i].power,
        dets[i].range_sum,
        dets[i].doppler_stat
    );
    $fdisplay(fd, "end");
    $fclose(fd);
    list_fd = $fopen($sformatf("%s/%s_cfar.list", outdir, test_name), "a");
    $fdisplay(list_fd, "%s", path);
    $fclose(list_fd);
  endfunction

  function automatic void set_stamp(frame_rec f, ref logic [31:0] header[16]);
    logic [63:0] stamp;
    if (frame_stamp(f, stamp)) stamps_checked++;
    else stamps_unwatched++;
    header[12] = stamp[31:0];
    header[13] = stamp[63:32];
  endfunction

  // Compare the list of a frame with the detector model. With the map export
  // the model runs on the cells the block wrote, which are checked against the
  // frame model on their own, and every word must match. Without it the model
  // runs on the frame model's cells, positions must match and values must lie
  // within the map error bound.
  task automatic check_list(frame_rec f);  /*verilator no_inline_task*/
    lh_cfar_model::det_t expected[$];
    lh_cfar_model::det_t from_model[$];
    logic [31:0] cells[];
    logic signed [7:0] exponent;
    logic [31:0] header[16];
    logic [31:0] entry[4];
    logic [AXI_DATA_W-1:0] written;
    logic [31:0] flags;
    bit exact;
    int cap;
    int count;
    int bad_entries;
    real largest;

    exact = MAP_EXPORT_EN && f.expect_map;
    if (exact) begin
      lh_cfar_model::detect(f.dut_cells, f.num_symbols, 8'(f.map_words[3]), f.cfar, expected);
      dump_detections(f, f.dut_cells, 8'(f.map_words[3]), expected, "");
    end
    if (f.expect_map && (!MAP_EXPORT_EN || f.list_vs_tlm)) begin
      model_cells(f, cells, exponent);
      lh_cfar_model::detect(cells, f.num_symbols, exponent, f.cfar, from_model);
      dump_detections(f, cells, exponent, from_model, "_model");
      if (!MAP_EXPORT_EN) expected = from_model;
    end
    f.dut_cells.delete();
    f.entries_found = expected.size();
    cap = int'(f.cfar.det_cap);
    count = expected.size() < cap ? expected.size() : cap;
    flags = f.expect_flags | (expected.size() > cap ? FLAG_OVERFLOW : 32'h0);
    $display("frame %0d: %0d detections, %0d entries expected, list flags %h", f.seq,
             expected.size(), count, flags);

    // Opening and final headers
    lh_cfar_model::header_words(expected, f.num_symbols, f.cfar, 32'(f.seq), f.expect_flags,
                                f.range_start, f.ctx, 1'b0, header);
    set_stamp(f, header);
    for (int w = 0; w < 16; w++)
      if (f.list_opening[w] != header[w])
        fail($sformatf(
             "frame %0d: opening list header word %0d is %h, expected %h",
             f.seq,
             w,
             f.list_opening[w],
             header[w]
             ));
    lh_cfar_model::header_words(expected, f.num_symbols, f.cfar, 32'(f.seq), f.expect_flags,
                                f.range_start, f.ctx, 1'b1, header);
    set_stamp(f, header);
    for (int w = 0; w < 16; w++)
      if (f.list_words[w] != header[w])
        fail($sformatf(
             "frame %0d: final list header word %0d is %h, expected %h",
             f.seq,
             w,
             f.list_words[w],
             header[w]
             ));
    if (f.list_words[3] != flags)
      fail($sformatf("frame %0d: list flags %h, expected %h", f.seq, f.list_words[3], flags));
    if (MAP_EXPORT_EN && f.map_words[4][4] && expected.size() <= cap)
      fail($sformatf("frame %0d: map header shows OVERFLOW, the list did not overflow", f.seq));

    // Entries
    if (f.list_entries.num() != count)
      fail($sformatf(
           "frame %0d: %0d list entries written, expected %0d", f.seq, f.list_entries.num(), count
           ));
    largest = exact || count == 0 ? 0.0 : f.tlm.max_cell();
    bad_entries = 0;
    for (int i = 0; i < count; i++) begin
      bit good;
      lh_cfar_model::entry_words(expected[i], entry);
      if (!f.list_entries.exists(i)) begin
        fail($sformatf("frame %0d: entry %0d not written", f.seq, i));
        continue;
      end
      written = f.list_entries[i];
      if (exact) good = written == {entry[3], entry[2], entry[1], entry[0]};
      else
        good = written[31:0] == entry[0] && value_matches(
            written[63:32], entry[1], 1, largest
        ) && value_matches(
            written[95:64], entry[2], 2 * int'(f.cfar.train_r), largest
        ) && value_matches(
            written[127:96], entry[3], f.cfar.os_mode ? 1 : 2 * int'(f.cfar.train_d), largest
        );
      if (!good) begin
        if (bad_entries < REPORT_LIMIT)
          $display(
              "  frame %0d entry %0d: %h, model %h",
              f.seq,
              i,
              written,
              {
                entry[3], entry[2], entry[1], entry[0]
              }
          );
        bad_entries++;
      end
    end
    if (bad_entries != 0)
      fail($sformatf(
           "frame %0d: %0d of %0d list entries differ from the model", f.seq, bad_entries, count));

    // The model on the frame model's cells finds the same cells as on the block's
    if (exact && f.list_vs_tlm) begin
      bit same;
      same = from_model.size() == expected.size();
      foreach (expected[i])
      if (same && (from_model[i].row != expected[i].row ||
                   from_model[i].doppler != expected[i].doppler))
        same = 1'b0;
      if (!same)
        fail($sformatf(
             "frame %0d: detections on the written map (%0d) and on the model map (%0d) differ",
             f.seq,
             expected.size(),
             from_model.size()
             ));
    end
    f.list_expected = expected;
  endtask

  // Final headers, in the order they are acknowledged
  task automatic map_header_arrived(frame_rec f, header_event event_data);  /*verilator no_inline_task*/
    int seq;
    seq = f.seq;
    if (f.map_done) fail($sformatf("frame %0d: second final map header", seq));
    f.map_done = 1'b1;
    f.map_words = event_data.words;
    f.header_cycle = event_data.b_cycle;
    f.header_dropped = int'(event_data.words[5]);

    if (event_data.words[0] != MAP_HDR_MAGIC)
      fail($sformatf("frame %0d: magic %h", seq, event_data.words[0]));
    if (event_data.words[2] != 32'(f.num_symbols))
      fail($sformatf("frame %0d: M %0d, expected %0d", seq, event_data.words[2], f.num_symbols));
    if ((event_data.words[4] & ~FLAG_OVERFLOW) != f.expect_flags)
      fail($sformatf("frame %0d: flags %h, expected %h", seq, event_data.words[4], f.expect_flags));
    if (event_data.words[4][4] && !CFAR_EN)
      fail($sformatf("frame %0d: OVERFLOW in a build without the detector", seq));
    if (event_data.opening[4] != 0)
      fail($sformatf("frame %0d: opening map header flags %h", seq, event_data.opening[4]));
    if (!f.any_dropped && event_data.words[5] != 32'(f.expect_dropped))
      fail(
          $sformatf(
          "frame %0d: %0d dropped symbols, expected %0d", seq, event_data.words[5], f.expect_dropped
          ));
    if (event_data.words[6] != 32'(f.range_start))
      fail($sformatf(
           "frame %0d: RANGE_START %0d, expected %0d", seq, event_data.words[6], f.range_start));
    if (event_data.words[7] != 32'(event_data.ctx))
      fail($sformatf(
           "frame %0d: context word %0d, written at context %0d",
           seq,
           event_data.words[7],
           event_data.ctx
           ));
    f.map_opening = event_data.opening;
    for (int w = 8; w < 16; w++) begin
      if (w == 12 || w == 13) continue;
      if (event_data.words[w] != 0)
        fail($sformatf("frame %0d: header word %0d is %h", seq, w, event_data.words[w]));
      if (event_data.opening[w] != 0)
        fail($sformatf("frame %0d: opening header word %0d is %h", seq, w, event_data.opening[w]));
    end
    check_stamp(f, "opening map header", event_data.opening);
    check_stamp(f, "final map header", event_data.words);

    f.failed_rows = event_data.failed_rows;

    // Drops that can only be the last symbols of the frame go into the model
    if (f.trailing_drops && f.header_dropped > 0 && f.header_dropped <= f.num_symbols) begin
      for (int s = f.num_symbols - f.header_dropped; s < f.num_symbols; s++) f.tlm.drop_symbol(s);
      f.tlm.finish_frame();
      f.compare_cells = 1'b1;
      $display("frame %0d: model with its last %0d symbols dropped", seq, f.header_dropped);
    end
    if (f.failed_rows.num() != 0 && !(f.expect_flags & FLAG_AXI_ERROR))
      fail($sformatf("frame %0d: %0d map words failed", seq, f.failed_rows.num()));
    if (f.expect_map) begin
      if (event_data.row_words + f.failed_rows.num() != RANGE_BINS * f.num_symbols / 4)
        fail($sformatf(
             "frame %0d: %0d of %0d map words written, %0d failed",
             seq,
             event_data.row_words,
             RANGE_BINS * f.num_symbols / 4,
             f.failed_rows.num()
             ));
      if (f.compare_cells) check_map(f, event_data.ctx);
      if (CFAR_EN) capture_cells(f, event_data.ctx);
    end else if (event_data.row_words != 0)
      fail($sformatf(
           "frame %0d: %0d map words written to a headers-only frame", seq, event_data.row_words));
  endtask

  function automatic void chan_header_arrived(frame_rec f, header_event event_data);
    if (!f.chan_en) fail($sformatf("frame %0d: channel map without CHAN_EN", f.seq));
    if (f.chan_done) fail($sformatf("frame %0d: second final channel map header", f.seq));
    f.chan_done = 1'b1;
    f.chan_words = event_data.words;
    f.chan_opening = event_data.opening;
    f.chan_failed = event_data.failed_rows;
    f.chan_row_words = event_data.row_words;
  endfunction

  // A channel map word as the block sent it
  function automatic logic [127:0] chan_row_word(frame_rec f, int index);
    logic [127:0] word;
    word = u_mem.peek(64'(CHMAP_BASE + 40'(f.ctx) * CHMAP_CTX_STRIDE + 40'(16 * index)));
    if (!f.chan_failed.exists(index)) return word;
    if (word == f.chan_failed[index])
      fail($sformatf(
           "frame %0d: channel map word %0d in memory after its write failed", f.seq, index));
    return f.chan_failed[index];
  endfunction

  // Channel map headers and cells, once the power map is in. Each cell is
  // checked against the model within the specification's bound, for its
  // format, and with the other channels against the power map cell.
  task automatic check_chan_map(frame_rec f);  /*verilator no_inline_task*/
    logic [31:0] expected[16];
    logic [127:0] word;
    logic [31:0] bits;
    logic signed [11:0] mantissa_i;
    logic signed [11:0] mantissa_q;
    logic signed [7:0] exponent;
    real value_re;
    real value_im;
    real model_re;
    real model_im;
    real chan_largest;
    real map_largest;
    real power;
    real map_value;
    real error;
    int m;
    int index;
    int bad_cells;
    int bad_format;
    int bad_sums;
    int magnitude;

    m = f.num_symbols;
    foreach (expected[w]) expected[w] = '0;
    expected[0] = CHMAP_MAGIC;
    expected[1] = 32'(f.seq);
    expected[2] = 32'(m);
    expected[6] = 32'(f.range_start);
    expected[7] = 32'(f.ctx);
    for (int w = 0; w < 16; w++) begin
      if (w inside {3, 4, 5, 12, 13}) continue;
      if (f.chan_opening[w] != expected[w])
        fail($sformatf(
             "frame %0d: opening channel map header word %0d is %h, expected %h",
             f.seq,
             w,
             f.chan_opening[w],
             expected[w]
             ));
      if (f.chan_words[w] != expected[w])
        fail($sformatf(
             "frame %0d: final channel map header word %0d is %h, expected %h",
             f.seq,
             w,
             f.chan_words[w],
             expected[w]
             ));
    end
    if (f.chan_opening[4] != 0)
      fail($sformatf("frame %0d: opening channel map header flags %h", f.seq, f.chan_opening[4]));
    if ((f.chan_words[4] & ~FLAG_OVERFLOW) != f.expect_flags)
      fail($sformatf(
           "frame %0d: channel map flags %h, expected %h", f.seq, f.chan_words[4], f.expect_flags));
    if (f.chan_words[3] != f.map_words[3] || f.chan_words[5] != f.map_words[5])
      fail($sformatf(
           "frame %0d: channel map exponent %0d and drops %0d, map %0d and %0d",
           f.seq,
           f.chan_words[3],
           f.chan_words[5],
           f.map_words[3],
           f.map_words[5]
           ));
    check_stamp(f, "opening channel map header", f.chan_opening);
    check_stamp(f, "final channel map header", f.chan_words);
    if (f.chan_failed.num() != 0 && !(f.expect_flags & FLAG_AXI_ERROR))
      fail($sformatf("frame %0d: %0d channel map words failed", f.seq, f.chan_failed.num()));
    if (!f.expect_map) begin
      if (f.chan_row_words != 0)
        fail($sformatf(
             "frame %0d: %0d channel map words written to a headers-only frame",
             f.seq,
             f.chan_row_words
             ));
      return;
    end
    if (f.chan_row_words + f.chan_failed.num() != NUM_CH * RANGE_BINS * m / 4) begin
      fail($sformatf(
           "frame %0d: %0d of %0d channel map words written, %0d failed",
           f.seq,
           f.chan_row_words,
           NUM_CH * RANGE_BINS * m / 4,
           f.chan_failed.num()
           ));
      return;
    end

    chan_largest = f.tlm.max_chan();
    map_largest = f.tlm.max_cell();
    bad_cells = 0;
    bad_format = 0;
    bad_sums = 0;
    for (int row = 0; row < RANGE_BINS; row++) begin
      for (int d = 0; d < m; d++) begin
        power = 0.0;
        for (int c = 0; c < NUM_CH; c++) begin
          index = (c * RANGE_BINS + row) * m + d;
          word = chan_row_word(f, index / 4);
          bits = word[32*(index%4)+:32];
          mantissa_i = bits[11:0];
          mantissa_q = bits[23:12];
          exponent = bits[31:24];
          value_re = real'(mantissa_i) * $pow(2.0, real'(exponent));
          value_im = real'(mantissa_q) * $pow(2.0, real'(exponent));
          power += value_re * value_re + value_im * value_im;

          // Zero only at the lowest exponent, and a full mantissa above it
          magnitude = mantissa_i < 0 ? -int'(mantissa_i) : int'(mantissa_i);
          if (mantissa_q > 0 && int'(mantissa_q) > magnitude) magnitude = int'(mantissa_q);
          if (mantissa_q < 0 && -int'(mantissa_q) > magnitude) magnitude = -int'(mantissa_q);
          if ((magnitude == 0 && int'(exponent) != CHAN_E_ZERO) ||
              (int'(exponent) > CHAN_E_ZERO && magnitude < CHAN_MANTISSA_MIN)) begin
            if (bad_format < REPORT_LIMIT)
              $display(
                  "  frame %0d channel %0d cell (%0d, %0d): %h not normalised",
                  f.seq,
                  c,
                  row,
                  d,
                  bits
              );
            bad_format++;
          end

          if (!f.compare_cells) continue;
          model_re = f.tlm.chan_re[f.tlm.chan_index(c, row, d)];
          model_im = f.tlm.chan_im[f.tlm.chan_index(c, row, d)];
          error = $sqrt((value_re - model_re) ** 2 + (value_im - model_im) ** 2);
          if (error > $sqrt(model_re ** 2 + model_im ** 2) / 1024.0 + chan_largest / 4096.0) begin
            if (bad_cells < REPORT_LIMIT)
              $display(
                  "  frame %0d channel %0d cell (%0d, %0d): %h = (%g, %g), model (%g, %g)",
                  f.seq,
                  c,
                  row,
                  d,
                  bits,
                  value_re,
                  value_im,
                  model_re,
                  model_im
              );
            bad_cells++;
          end
        end

        // The channels add up to the power map cell as written
        word = map_row_word(f, f.ctx, (row * m + d) / 4);
        map_value = $bitstoreal(lh_tlm::binary32_to_bits64(word[32*(d%4)+:32]));
        error = power > map_value ? power - map_value : map_value - power;
        if (error > map_largest / 4096.0 + map_value / 256.0) begin
          if (bad_sums < REPORT_LIMIT)
            $display(
                "  frame %0d cell (%0d, %0d): channels sum to %g, map %g",
                f.seq,
                row,
                d,
                power,
                map_value
            );
          bad_sums++;
        end
      end
    end
    $display(
        "frame %0d: channel map of %0d cells, %0d outside the bound, %0d badly formed, %0d sums off the map",
        f.seq, NUM_CH * RANGE_BINS * m, bad_cells, bad_format, bad_sums);
    if (bad_cells != 0)
      fail($sformatf("frame %0d: %0d channel map cells outside the error bound", f.seq, bad_cells));
    if (bad_format != 0)
      fail($sformatf("frame %0d: %0d channel map cells not normalised", f.seq, bad_format));
    if (bad_sums != 0)
      fail($sformatf(
           "frame %0d: %0d cells where the channels do not sum to the map", f.seq, bad_sums));
  endtask

  function automatic void list_header_arrived(frame_rec f, header_event event_data);
    if (f.list_done) fail($sformatf("frame %0d: second final list header", f.seq));
    f.list_done = 1'b1;
    f.list_words = event_data.words;
    f.list_opening = event_data.opening;
    f.list_entries = event_data.entries;
    f.list_cycle = event_data.b_cycle;
  endfunction

  // Latency from the last accepted sample to the last header response
  task automatic check_latency(frame_rec f);  /*verilator no_inline_task*/
    logic [31:0] latency;
    longint measured;
    longint spread;
    longint last_cycle;

    // The latency register follows the release of the context
    repeat (16) @(posedge clk);
    reg_read(REG_LATENCY_LAST, latency);
    f.latency_clocks = longint'(latency);
    if (!f.expect_map) return;
    $display("MEASURE latency_frame%0d_clocks %0d %0d", f.seq, latency, LATENCY_TARGET);
    $display("MEASURE latency_frame%0d_ms %.3f %.3f", f.seq, real'(latency) / CLOCK_HZ * 1.0e3,
             real'(LATENCY_TARGET) / CLOCK_HZ * 1.0e3);
    if (f.latency_target && longint'(latency) > LATENCY_TARGET)
      fail($sformatf("frame %0d: latency %0d clocks over the target", f.seq, latency));
    // Frames planned by hand in the abort tests have no port watch
    if (!f.watched) return;
    if (f.last_sample_cycle < 0) begin
      fail($sformatf("frame %0d: the last sample was not seen at the ports", f.seq));
      return;
    end
    last_cycle = CFAR_EN ? f.list_cycle : f.header_cycle;
    measured = last_cycle - f.last_sample_cycle;
    spread = f.last_sample_cycle - f.first_channel_cycle;
    if (CFAR_EN) begin
      $display("MEASURE list_latency_frame%0d_ms %.4f 2.5", f.seq,
               real'(measured) / CLOCK_HZ * 1.0e3);
      if (f.latency_target && measured > LATENCY_TARGET)
        fail($sformatf("frame %0d: list written %0d clocks after the last sample", f.seq, measured
             ));
    end
    $display(
        "frame %0d: last sample accepted at cycle %0d (channels %0d clocks apart), header answered at %0d, %0d clocks, LATENCY_LAST %0d",
        f.seq, f.last_sample_cycle, spread, last_cycle, measured, latency);
    // LATENCY_LAST counts from channel 0's beat with the last sample
    if (longint'(latency) > last_cycle - f.channel_cycle[0] + LATENCY_SLACK ||
        longint'(latency) + LATENCY_SLACK < last_cycle - f.channel_cycle[0])
      fail($sformatf(
           "frame %0d: LATENCY_LAST %0d, channel 0 to header at the ports %0d",
           f.seq,
           latency,
           last_cycle - f.channel_cycle[0]
           ));
  endtask

  initial begin
    header_event event_data;
    frame_rec f;
    int seq;
    forever begin
      header_events.get(event_data);
      seq = int'(event_data.words[1]);
      f   = find_frame(seq);
      $display("cycle %0d: final %s header of frame %0d, context %0d, flags %h", cycle,
               event_data.is_list ? "list" : event_data.is_chan ? "channel map" : "map", seq,
               event_data.ctx, event_data.words[event_data.is_list?3 : 4]);
      if (f == null) begin
        fail($sformatf("final header with unexpected sequence number %0d", seq));
        continue;
      end
      if (f.ctx >= 0 && f.ctx != event_data.ctx)
        fail($sformatf("frame %0d: headers at contexts %0d and %0d", seq, f.ctx, event_data.ctx));
      f.ctx = event_data.ctx;
      if (event_data.is_list) list_header_arrived(f, event_data);
      else if (event_data.is_chan) chan_header_arrived(f, event_data);
      else map_header_arrived(f, event_data);
      if ((MAP_EXPORT_EN && !f.map_done) || (CFAR_EN && !f.list_done) || (f.chan_en && !f.chan_done))
        continue;

      if (f.chan_en) check_chan_map(f);
      if (CFAR_EN) check_list(f);
      check_latency(f);
      f.checked = 1'b1;
    end
  end

  // Tests, selected with +test=<name>

  localparam logic [31:0] CTRL_RUN = 32'h1;
  localparam logic [31:0] CTRL_RUN_COMMIT = 32'h3;
  localparam logic [31:0] STATUS_IDLE_BIT = 32'h1;
  localparam logic [31:0] STATUS_COMMIT_BIT = 32'h4;
  localparam int MARKER_OFFSET = 37;
  localparam longint DRAIN_LIMIT = 3_000_000;
  localparam longint COMMIT_LIMIT = 1_600_000;

  int watchdog_cycles = 6_000_000;
  int marker_count = 0;
  longint last_marker_cycle = -1;
  int next_seq = 0;
  longint run_clocks = 0;
  int run_frames_count = 0;
  real xform_fraction = -1.0;

  // Outcomes other than a clean map, by sequence number, set before the run
  logic [31:0] planned_flags[int];
  bit planned_unknown_drops[int];
  bit planned_skips[int];
  bit trailing_drops[int];

  always @(posedge clk) begin
    if (tx_marker) begin
      marker_count <= marker_count + 1;
      last_marker_cycle <= cycle;
    end
  end

  logic [31:0] cfg_extra = '0;

  function automatic logic [31:0] frame_cfg(int num_symbols);
    case (num_symbols)
      128: return cfg_extra | 32'(FLEN_128);
      256: return cfg_extra | 32'(FLEN_256);
      default: return cfg_extra | 32'(FLEN_512);
    endcase
  endfunction

  function automatic real wall_seconds();
    int  fd;
    real seconds;
    void'($system($sformatf("date +%%s.%%N > %s/%s.clock", outdir, test_name)));
    fd = $fopen($sformatf("%s/%s.clock", outdir, test_name), "r");
    seconds = 0.0;
    if (fd != 0) begin
      void'($fscanf(fd, "%f", seconds));
      $fclose(fd);
    end
    return seconds;
  endfunction

  // Coefficient and window bank 0 through the table ports
  task automatic write_tables();  /*verilator no_inline_task*/
    reg_write(REG_COEF_ADDR, 32'h0);
    for (int k = 0; k < FFT_N; k++) reg_write(REG_COEF_DATA, 32'(model_coef[k]));
    reg_write(REG_WIN_ADDR, 32'h0);
    for (int m = 0; m < M_MAX; m++) reg_write(REG_WIN_DATA, 32'(model_window[m]));
  endtask

  // Tapered coefficients with guard bands, DC, reserved bins and a block of
  // data bins at zero, and a Hamming window over the frame
  function automatic void make_tables(lh_scene scene, int num_symbols);
    for (int k = 0; k < FFT_N; k++)
    model_coef[k] = scene.active(k) && !(k >= 200 && k < 216) ?
        32768 + int'(32767.0 * $cos(2.0 * lh_scene::PI * lh_scene::signed_bin(k) / 2048.0)) : 0;
    for (int m = 0; m < M_MAX; m++)
    model_window[m] = m < num_symbols ?
        int'(65535.0 * (0.54 - 0.46 * $cos(2.0 * lh_scene::PI * m / (num_symbols - 1)))) : 0;
  endfunction

  function automatic lh_scene standard_scene(int unsigned seed);
    lh_scene scene;
    scene = new(seed);
    scene.add_standard_targets();
    scene.marker_offset = MARKER_OFFSET;
    scene.finish();
    return scene;
  endfunction

  // Clocks from the first sample of one symbol to the first of another
  function automatic longint span_clocks(lh_scene scene, int first, int count);
    return (5 * (scene.symbol_start(first + count) - scene.symbol_start(first))) / 2;
  endfunction

  task automatic reset_block(int cycles);  /*verilator no_inline_task*/
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic program_bases();  /*verilator no_inline_task*/
    reg_write(REG_CT_BASE_LO, CT_BASE[31:0]);
    reg_write(REG_CT_BASE_HI, 32'(CT_BASE[39:32]));
    reg_write(REG_MAP_BASE_LO, MAP_BASE[31:0]);
    reg_write(REG_MAP_BASE_HI, 32'(MAP_BASE[39:32]));
    reg_write(REG_LIST_BASE_LO, LIST_BASE[31:0]);
    reg_write(REG_LIST_BASE_HI, 32'(LIST_BASE[39:32]));
    reg_write(ADDR_CHAN_BASE_LO, CHMAP_BASE[31:0]);
    reg_write(ADDR_CHAN_BASE_HI, 32'(CHMAP_BASE[39:32]));
    reg_write(REG_IRQ_ENABLE, 32'h3F);
  endtask

  // Detector settings of the next commit
  task automatic write_detector(lh_cfar_cfg_t cfg);  /*verilator no_inline_task*/
    if (!CFAR_EN) return;
    reg_write(REG_CFAR_CFG,
              32'(cfg.os_mode) << CCFG_MODE | 32'(cfg.k) << CCFG_K_LSB |
              32'(cfg.guard_r) << CCFG_GUARD_R_LSB | 32'(cfg.train_r) << CCFG_TRAIN_R_LSB |
              32'(cfg.guard_d) << CCFG_GUARD_D_LSB | 32'(cfg.train_d) << CCFG_TRAIN_D_LSB);
    reg_write(REG_CFAR_ALPHA, {cfg.alpha_d, cfg.alpha_r});
    reg_write(REG_CFAR_RANGE, {16'd0, cfg.max_range, cfg.min_range});
    reg_write(REG_DET_CAP, 32'(cfg.det_cap));
  endtask

  task automatic read_load(output longint cycles, output longint xform, output longint doppler);  /*verilator no_inline_task*/
    reg_read64(REG_CYCLES_LO, cycles);
    reg_read64(REG_XFORM_EN_LO, xform);
    reg_read64(REG_DOPPLER_EN_LO, doppler);
  endtask

  // One run of consecutive frames from a marker. Each frame's configuration
  // is committed while the one before it runs, and ENABLE is cleared once the
  // last frame has started. With enabled set the caller has already written
  // CTRL = ENABLE | COMMIT, and the first frame's settings join that commit.
  task automatic run_frames(lh_scene scene, int lengths[$], int range_starts[$], bit dump,
                            bit second_mapper, int lead_cycles = 0, bit probe_refusals = 0,
                            bit enabled = 0);  /*verilator no_inline_task*/
    lh_radio_synth synth;
    frame_rec planned[$];
    lh_cfar_cfg_t run_cfar[$];
    int total;
    int first_seq;
    int markers_before;
    int marker_beats_before;
    longint cycles_a;
    longint xform_a;
    longint doppler_a;
    longint cycles_b;
    longint xform_b;
    longint doppler_b;
    longint lost_before[NUM_CH];

    for (int c = 0; c < NUM_CH; c++) lost_before[c] = u_radio.beats_lost[c];
    synth = new(scene);
    first_seq = next_seq;
    total = 0;
    foreach (lengths[i]) begin
      frame_rec f;
      // A skipped frame has no record, but its frame start still takes the commit
      run_cfar.push_back(model_cfar);
      if (planned_skips.exists(next_seq)) begin
        total += lengths[i];
        next_seq++;
        continue;
      end
      f = plan_frame(scene, synth, next_seq, total, lengths[i], range_starts[i], dump);
      if (planned_flags.exists(next_seq)) begin
        f.expect_flags = planned_flags[next_seq];
        f.expect_map   = !planned_flags[next_seq][3];
      end
      if (planned_unknown_drops.exists(next_seq)) begin
        f.any_dropped   = 1'b1;
        f.compare_cells = 1'b0;
      end
      f.trailing_drops = trailing_drops.exists(next_seq);
      frames.push_back(f);
      planned.push_back(f);
      total += lengths[i];
      next_seq++;
      run_clocks += span_clocks(scene, f.first_symbol, f.num_symbols);
      run_frames_count++;
    end
    $display("cycle %0d: run of %0d frames, %0d symbols, models ready", cycle, lengths.size(),
             total);

    reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
    reg_write(REG_RANGE_START, 32'(range_starts[0]));
    reg_write(REG_FRAME_CFG, frame_cfg(lengths[0]));
    write_detector(run_cfar[0]);
    if (!enabled) reg_write(REG_CTRL, CTRL_RUN_COMMIT);
    poll_enable = 1'b1;
    markers_before = marker_count;
    marker_beats_before = marker_beats_seen;
    repeat (lead_cycles) @(posedge clk);

    fork
      u_radio.run(scene, 0, total - 1);

      begin : mapper
        int symbol;
        wait (marker_count > markers_before);
        foreach (planned[i]) planned[i].marker_cycle = last_marker_cycle;
        wait (marker_beats_seen > marker_beats_before);
        watch_last_samples(planned);
        if (second_mapper) switch_request = 1'b1;
        symbol = 0;
        foreach (lengths[i]) begin
          if (second_mapper) u_mapper_b.send_frame(scene, symbol, lengths[i]);
          else u_mapper_a.send_frame(scene, symbol, lengths[i]);
          symbol += lengths[i];
        end
      end

      begin : control
        if (probe_refusals) begin
          wait_status(STATUS_COMMIT_BIT, 0, COMMIT_LIMIT, "frame 0 to start");
          check_refusals(scene);
        end
        for (int i = 1; i < lengths.size(); i++) begin
          wait_status(STATUS_COMMIT_BIT, 0, COMMIT_LIMIT, $sformatf("frame %0d to start", i - 1));
          reg_write(REG_RANGE_START, 32'(range_starts[i]));
          reg_write(REG_FRAME_CFG, frame_cfg(lengths[i]));
          write_detector(run_cfar[i]);
          reg_write(REG_CTRL, CTRL_RUN_COMMIT);
        end
        wait_status(STATUS_COMMIT_BIT, 0, COMMIT_LIMIT, "the last frame to start");
        reg_write(REG_CTRL, 0);

        // Engine load over the last frame, with the frame before it in the back end
        read_load(cycles_a, xform_a, doppler_a);
        while (cycle < planned[$].marker_cycle + scene.air_end_cycle(
            total - 1
        ) - 3000)
        @(posedge clk);
        read_load(cycles_b, xform_b, doppler_b);
        if (lengths.size() > 1 && cycles_b > cycles_a)
          xform_fraction = real'(xform_b - xform_a) / real'(cycles_b - cycles_a);
      end
    join

    for (int c = 0; c < NUM_CH; c++)
      if (u_radio.beats_lost[c] != lost_before[c])
        fail($sformatf(
             "channel %0d: %0d beats never accepted", c, u_radio.beats_lost[c] - lost_before[c]));
  endtask

  // Run settings and bases are refused while in use and keep their values
  task automatic check_refusals(lh_scene scene);  /*verilator no_inline_task*/
    logic [31:0] value;
    reg_write(REG_CT_BASE_LO, 32'h0004_0000, 1'b1);
    reg_write(REG_MAP_BASE_HI, 32'h0000_0007, 1'b1);
    reg_write(REG_MARKER_OFFSET, 32'd5, 1'b1);
    reg_write(REG_CP_COUNT, 32'd14, 1'b1);
    reg_write(REG_CP_TABLE_BASE, 32'd80, 1'b1);
    reg_read(REG_CT_BASE_LO, value);
    if (value != CT_BASE[31:0]) fail($sformatf("CT_BASE_LO %h after a refused write", value));
    reg_read(REG_MAP_BASE_HI, value);
    if (value != 32'(MAP_BASE[39:32]))
      fail($sformatf("MAP_BASE_HI %h after a refused write", value));
    reg_read(REG_MARKER_OFFSET, value);
    if (value != 32'(scene.marker_offset))
      fail($sformatf("MARKER_OFFSET %0d after a refused write", value));
    reg_read(REG_CP_COUNT, value);
    if (value != 32'(CP_DEFAULT_COUNT))
      fail($sformatf("CP_COUNT %0d after a refused write", value));
    reg_read(REG_CP_TABLE_BASE, value);
    if (value != 32'(CP_LONG)) fail($sformatf("CP_TABLE0 %0d after a refused write", value));
  endtask

  task automatic wait_frames_checked(longint limit);  /*verilator no_inline_task*/
    longint since;
    bit pending;
    since = cycle;
    wait_status(STATUS_IDLE_BIT, STATUS_IDLE_BIT, limit, "STATUS.IDLE");
    do begin
      pending = 1'b0;
      foreach (frames[i]) if (!frames[i].checked) pending = 1'b1;
      if (pending) @(posedge clk);
      if (cycle - since > limit) begin
        foreach (frames[i])
        if (!frames[i].checked) fail($sformatf("frame %0d: final headers missing", frames[i].seq));
        return;
      end
    end while (pending);
    $display("cycle %0d: block idle, every frame checked", cycle);
  endtask

  // Counters once the block is idle; a negative expectation is not checked
  task automatic check_counters(int framed, int dropped, int skipped, int ref_errors);  /*verilator no_inline_task*/
    logic [31:0] value[6];
    logic [31:0] seq;
    logic [APB_ADDR_W-1:0] addr[6] = '{
        REG_SYM_FRAMED,
        REG_SYM_DONE,
        REG_SYM_DROPPED,
        REG_FRAMES_SKIPPED,
        REG_REF_ERRORS,
        REG_AXI_ERRORS
    };
    int header_dropped;

    // Done and dropped before framed, so the bound invariant sees every read
    reg_read(addr[1], value[1]);
    reg_read(addr[2], value[2]);
    reg_read(addr[0], value[0]);
    for (int i = 3; i < 6; i++) reg_read(addr[i], value[i]);
    reg_read(REG_FRAME_SEQ, seq);
    $display(
        "counters: framed %0d done %0d dropped %0d skipped %0d ref errors %0d AXI errors %0d, FRAME_SEQ %0d",
        value[0], value[1], value[2], value[3], value[4], value[5], seq);
    if (value[0] != value[1] + value[2])
      fail(
          $sformatf(
          "idle with SYM_FRAMED %0d != SYM_DONE %0d + SYM_DROPPED %0d", value[0], value[1], value[2]
          ));
    if (framed >= 0 && value[0] != 32'(framed))
      fail($sformatf("SYM_FRAMED %0d, expected %0d", value[0], framed));
    if (dropped >= 0 && value[2] != 32'(dropped))
      fail($sformatf("SYM_DROPPED %0d, expected %0d", value[2], dropped));
    if (skipped >= 0 && value[3] != 32'(skipped))
      fail($sformatf("FRAMES_SKIPPED %0d, expected %0d", value[3], skipped));
    if (ref_errors >= 0 && value[4] != 32'(ref_errors))
      fail($sformatf("REF_ERRORS %0d, expected %0d", value[4], ref_errors));
    if (value[5] != 32'(monitor_axi_errors))
      fail($sformatf("AXI_ERRORS %0d, bus shows %0d error bursts", value[5], monitor_axi_errors));
    if (next_seq > 0 && seq != 32'(next_seq - 1))
      fail($sformatf("FRAME_SEQ %0d, expected %0d", seq, next_seq - 1));

    // Without skipped frames every drop is counted in the map header of its frame
    if (MAP_EXPORT_EN && value[3] == 0) begin
      header_dropped = 0;
      foreach (frames[i])
      if (frames[i].header_dropped > 0) header_dropped += frames[i].header_dropped;
      if (32'(header_dropped) != value[2])
        fail($sformatf(
             "map headers count %0d dropped symbols, SYM_DROPPED %0d", header_dropped, value[2]));
    end
  endtask

  task automatic check_irq();  /*verilator no_inline_task*/
    logic [31:0] status;
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_FRAME_DONE] || !status[IRQ_MAP_DONE] || !irq)
      fail($sformatf("IRQ_STATUS %h, o_irq %0b after complete frames", status, irq));
    reg_write(REG_IRQ_STATUS, status);
    reg_read(REG_IRQ_STATUS, status);
    repeat (2) @(posedge clk);
    if (status != 0 || irq) fail($sformatf("IRQ_STATUS %h, o_irq %0b after clearing", status, irq));
  endtask

  task automatic report_load(bit full_rate);  /*verilator no_inline_task*/
    longint cycles;
    longint xform;
    longint doppler;
    real doppler_fraction;
    read_load(cycles, xform, doppler);
    doppler_fraction = real'(doppler) / real'(run_clocks);
    $display("load: %0d cycles, shared engine %0d, Doppler engine %0d, %0d frames of %0d clocks",
             cycles, xform, doppler, run_frames_count, run_clocks);
    if (xform_fraction >= 0.0) begin
      $display("MEASURE xform_enabled_fraction %.4f %.2f", xform_fraction, XFORM_TARGET);
      if (full_rate && xform_fraction > XFORM_TARGET)
        fail($sformatf("shared engine enabled %.4f of a steady frame", xform_fraction));
    end
    $display("MEASURE doppler_enabled_fraction %.4f %.2f", doppler_fraction, DOPPLER_TARGET);
    if (full_rate && doppler_fraction > DOPPLER_TARGET)
      fail($sformatf("Doppler engine enabled %.4f of the frame time", doppler_fraction));
  endtask

  task automatic start_block();  /*verilator no_inline_task*/
    u_radio.gap_percent = 20;
    u_radio.skew = '{0, 3, 7, 1};
    u_mapper_a.stall_percent = 20;
    u_mapper_b.stall_percent = 20;
    reset_block(20);
    program_bases();
    reg_write(REG_CTRL, 32'h8);
  endtask

  // Tests
  task automatic test_scene(int num_symbols, int num_frames);  /*verilator no_inline_task*/
    int lengths[$];
    int starts[$];
    longint sim_start;
    real wall_start;
    real wall;
    logic [31:0] dropped;

    start_block();
    for (int i = 0; i < num_frames; i++) begin
      lengths.push_back(num_symbols);
      starts.push_back(0);
    end
    sim_start  = cycle;
    wall_start = wall_seconds();
    run_frames(standard_scene(1), lengths, starts, 1'b1, 1'b0, 0, 1'b1);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(num_symbols * num_frames, 0, 0, 0);
    reg_read(REG_SYM_DROPPED, dropped);
    $display("MEASURE dropped_symbols_m%0d %0d 0", num_symbols, dropped);
    report_load(1'b1);
    check_irq();
    wall = wall_seconds() - wall_start;
    $display("simulated %0d cycles in %.1f s, %.0f cycles per second", cycle - sim_start, wall,
             wall > 0.0 ? real'(cycle - sim_start) / wall : 0.0);
  endtask

  // 512, 128 and 512 symbols, with a different first range bin in the middle
  task automatic test_flen_change();  /*verilator no_inline_task*/
    start_block();
    run_frames(standard_scene(3), '{512, 128, 512}, '{0, 2, 1}, 1'b0, 1'b0);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(1152, 0, 0, 0);
    report_load(1'b1);
    foreach (frames[i])
      if (frames[i].latency_clocks < 0)
        fail($sformatf("frame %0d: no latency measured", frames[i].seq));
  endtask

  // Reset with a write burst half sent, then a transfer on every port in the
  // first cycle after reset, then a clean frame
  task automatic test_reset();  /*verilator no_inline_task*/
    lh_scene scene;
    logic [31:0] id;
    logic id_error;
    bit id_done;
    logic [31:0] value;
    longint release_cycle;
    longint since;

    start_block();

    // The streams must stay beat-aligned across reset, and a skewed channel
    // would lose a different number of beats while the block is in reset
    if (!$test$plusargs("reset_skew")) u_radio.skew = '{default: 0};
    scene = standard_scene(5);
    reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
    reg_write(REG_FRAME_CFG, frame_cfg(128));
    reg_write(REG_CTRL, CTRL_RUN_COMMIT);
    poll_enable = 1'b1;

    fork
      u_radio.run(scene, 0, 59);
      begin
        wait (marker_count > 0);
        u_mapper_a.send_frame(scene, 0, 128);
      end
    join_none

    wait (marker_count > 0);
    while (cycle < last_marker_cycle + scene.air_end_cycle(40)) @(posedge clk);
    since = cycle;
    while (!(aw_waiting.size() > 0 && aw_waiting[0].data.size() > 0) && cycle - since < 30000)
      @(posedge clk);
    if (aw_waiting.size() == 0) fail("no write burst in flight to reset into");
    pause_poller();
    $display(
        "cycle %0d: reset with %0d write bursts outstanding, %0d of %0d beats of the next sent",
        cycle, u_mem.outstanding(1), aw_waiting.size() > 0 ? aw_waiting[0].data.size() : 0,
        aw_waiting.size() > 0 ? aw_waiting[0].len + 1 : 0);
    rst_n <= 1'b0;
    repeat (30) @(posedge clk);

    // The APB setup phase, a beat on every receive channel and a reference
    // beat are all offered in the first cycle with reset released
    id_done = 1'b0;
    fork
      begin
        u_apb.read(REG_ID, id, id_error);
        id_done = 1'b1;
      end
    join_none
    inject_arm = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    repeat (4) @(posedge clk);
    while (!id_done) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++)
      if (inject_rx[c] || inject_rx_cycle[c] != release_cycle + 1)
        fail($sformatf(
             "channel %0d: beat offered in the first cycle after reset taken %0d cycles later",
             c,
             inject_rx_cycle[c] - release_cycle - 1
             ));
    if (inject_ref || inject_ref_cycle != release_cycle + 1)
      fail($sformatf(
           "reference beat offered in the first cycle after reset taken %0d cycles later",
           inject_ref_cycle - release_cycle - 1
           ));
    if (id != ID_EXPECTED || id_error)
      fail($sformatf("ID read across reset release gave %h, PSLVERR %0b", id, id_error));

    // Reset state
    reg_read(REG_STATUS, value);
    if (value[STATUS_IDLE] != 1'b1 || value[STATUS_RUNNING] || value[6:4] != 0)
      fail($sformatf("STATUS %h after reset", value));
    reg_read(REG_SYM_FRAMED, value);
    if (value != 0) fail($sformatf("SYM_FRAMED %0d after reset", value));
    reg_read(REG_FRAME_CFG, value);
    if (value != 32'(FLEN_512)) fail($sformatf("FRAME_CFG %h after reset", value));
    wait (!u_radio.busy);
    $display("beats lost in reset: %0d %0d %0d %0d", u_radio.beats_lost[0], u_radio.beats_lost[1],
             u_radio.beats_lost[2], u_radio.beats_lost[3]);

    // The frame cut by reset never completes and sequence numbers start again
    frames.delete();
    next_seq = 0;
    run_clocks = 0;
    run_frames_count = 0;
    program_bases();
    reg_write(REG_CTRL, 32'h8);
    run_frames(standard_scene(6), '{128}, '{0}, 1'b0, 1'b1);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(128, 0, 0, -1);
  endtask

  // Abort in mid-frame with the mapper still sending, then a new run
  task automatic test_abort();  /*verilator no_inline_task*/
    lh_scene scene;
    frame_rec aborted;
    logic [31:0] value;

    start_block();
    scene = standard_scene(7);
    aborted = new();
    aborted.seq = 0;
    aborted.scene = scene;
    aborted.num_symbols = 128;
    aborted.range_start = 0;
    aborted.expect_map = 1'b0;
    aborted.any_dropped = 1'b1;
    aborted.expect_flags = FLAG_VALID | FLAG_ABORTED | FLAG_HEADERS_ONLY;
    frames.push_back(aborted);
    next_seq = 1;

    reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
    reg_write(REG_FRAME_CFG, frame_cfg(128));
    reg_write(REG_CTRL, CTRL_RUN_COMMIT);
    poll_enable = 1'b1;

    fork
      u_radio.run(scene, 0, 69);
      begin
        wait (marker_count > 0);
        u_mapper_a.send_frame(scene, 0, 128);
      end
    join_none

    wait (marker_count > 0);
    while (cycle < last_marker_cycle + scene.air_end_cycle(60) - 700) @(posedge clk);
    $display("cycle %0d: abort in symbol 60", cycle);
    reg_write(REG_CTRL, 32'h4);
    reg_read(REG_CTRL, value);
    if (value[CTRL_ENABLE] || value[CTRL_ABORT]) fail($sformatf("CTRL %h after ABORT", value));
    wait (!u_radio.busy);
    wait_status(STATUS_IDLE_BIT, STATUS_IDLE_BIT, DRAIN_LIMIT, "STATUS.IDLE after abort");
    repeat (2000) if (!aborted.checked) @(posedge clk);
    if (!aborted.checked) fail("aborted frame has no final header");
    check_counters(-1, -1, 0, -1);

    // Restart while the first mapper still sends the aborted run. Its beats
    // reach the enabled block before the marker, and the second mapper takes
    // the port between packets after the marker.
    if (!u_mapper_a.busy) fail("mapper finished before the restart, so the case is not covered");
    run_clocks = 0;
    run_frames_count = 0;
    run_frames(standard_scene(8), '{128}, '{0}, 1'b0, 1'b1, 8000);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(-1, -1, 0, -1);
  endtask

  // Reference three symbols late and stalled: the symbols that the buffering
  // rules drop are counted and left out of the map, and nothing hangs
  task automatic test_late_ref();  /*verilator no_inline_task*/
    lh_scene scene;
    logic [31:0] dropped;
    logic [31:0] status;
    start_block();
    scene                    = standard_scene(9);
    u_mapper_a.late_cycles   = 3 * 2740;
    u_mapper_a.stall_percent = 30;
    u_mapper_a.stall_cap     = 300;
    if (!predict_late_drops(scene, 128, u_mapper_a.late_cycles, u_mapper_a.stall_cap, model_drops))
      fail("the buffering rules leave the drops open, so the map cannot be checked");
    run_frames(scene, '{128}, '{0}, 1'b0, 1'b0);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(128, model_drops.size(), 0, 0);
    reg_read(REG_SYM_DROPPED, dropped);
    reg_read(REG_IRQ_STATUS, status);
    $display("late reference: %0d symbols dropped", dropped);
    if (dropped == 0) fail("no symbol dropped with the reference three symbols late");
    if (frames[0].header_dropped != int'(dropped))
      fail($sformatf(
           "header counts %0d dropped symbols, SYM_DROPPED %0d", frames[0].header_dropped, dropped
           ));
    if (!status[IRQ_SYM_DROPPED]) fail("SYM_DROPPED interrupt not raised");
  endtask

  // A tile write of the first frame gets SLVERR, and the range is cleared once
  // it has answered, so the second frame is clean
  task automatic test_axi_error();  /*verilator no_inline_task*/
    start_block();
    for (int k = 0; k < NUM_CTX; k++)
      u_mem.add_error_range(64'(CT_BASE + 40'(k) * CT_CTX_STRIDE + 40'h2000),
                            64'(CT_BASE + 40'(k) * CT_CTX_STRIDE + 40'h2100), AXI_RESP_SLVERR, 1'b1,
                            1'b0);
    fork
      begin
        wait (monitor_axi_errors > 0);
        u_mem.clear_error_ranges();
      end
    join_none
    planned_flags[0] = FLAG_VALID | FLAG_AXI_ERROR | FLAG_HEADERS_ONLY;
    run_frames(standard_scene(11), '{128, 128}, '{0, 0}, 1'b0, 1'b0);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(256, 0, 0, 0);
    if (monitor_axi_errors != 1)
      fail($sformatf("%0d error bursts, the case needs exactly one", monitor_axi_errors));
  endtask

  // Guard bands, DC and reserved bins masked by the coefficient table, on a
  // reference that mixes QPSK DMRS with data of every order
  task automatic test_masked();  /*verilator no_inline_task*/
    lh_scene scene;
    scene = new(13);
    scene.add_standard_targets();
    scene.marker_offset = MARKER_OFFSET;
    scene.data_code = 0;
    scene.reserved_bins = '{7, 100, 101, 900, 1000};
    scene.finish();
    start_block();
    make_tables(scene, 128);
    write_tables();
    model_coef_en = 1'b1;
    cfg_extra[FCFG_COEF_EN] = 1'b1;
    fork
      run_frames(scene, '{128}, '{0}, 1'b0, 1'b0);

      // Bank 0 is in use by the live frame, bank 1 is free
      begin
        wait_status(32'h6, 32'h2, COMMIT_LIMIT, "frame 0 to run");
        reg_write(REG_COEF_ADDR, 32'h0);
        reg_write(REG_COEF_DATA, 32'h1234, 1'b1);
        reg_write(REG_COEF_ADDR, 32'h1_0000);
        reg_write(REG_COEF_DATA, 32'h1234);
        reg_write(REG_FRAME_CFG, 32'h3, 1'b1);
      end
    join
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(128, 0, 0, 0);
  endtask

  // Static clutter with window, coefficients and clutter removal: the moving
  // targets stay and the stationary one vanishes
  task automatic test_clutter();  /*verilator no_inline_task*/
    lh_scene scene;
    scene = new(15);
    scene.add_standard_targets();
    scene.add_static_clutter();
    scene.marker_offset = MARKER_OFFSET;
    scene.data_code = 0;
    scene.finish();
    start_block();
    make_tables(scene, 256);
    write_tables();
    model_coef_en = 1'b1;
    model_win_en = 1'b1;
    model_clutter = 1'b1;
    cfg_extra[FCFG_COEF_EN] = 1'b1;
    cfg_extra[FCFG_WIN_EN] = 1'b1;
    cfg_extra[FCFG_CLUTTER_EN] = 1'b1;
    run_frames(scene, '{256}, '{3}, 1'b0, 1'b0);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(256, 0, 0, 0);
  endtask

  function automatic real map_word(int ctx, int num_symbols, int row, int column);
    logic [127:0] word;
    word = u_mem.peek(
        64'(MAP_BASE + 40'(ctx) * MAP_CTX_STRIDE + 40'(4 * (row * num_symbols + column))));
    return $bitstoreal(lh_tlm::binary32_to_bits64(word[32*(column%4)+:32]));
  endfunction

  // The cell a block would write if blank symbols went into the clutter mean
  // as zeros. Blank profiles are zero in the model, so the plain sum works.
  function automatic real mean_fault_cell(lh_tlm tlm, int row, int column);
    real mean_re;
    real mean_im;
    real sum_re;
    real sum_im;
    real angle;
    real x_re;
    real x_im;
    real power;
    int  m;
    m = tlm.num_symbols;
    power = 0.0;
    for (int c = 0; c < NUM_CH; c++) begin
      mean_re = 0.0;
      mean_im = 0.0;
      for (int s = 0; s < m; s++) begin
        mean_re += tlm.profile_re[tlm.index(s, c, row)];
        mean_im += tlm.profile_im[tlm.index(s, c, row)];
      end
      mean_re /= m;
      mean_im /= m;
      sum_re = 0.0;
      sum_im = 0.0;
      for (int s = 0; s < m; s++) begin
        if (!tlm.processed(s)) continue;
        x_re  = tlm.profile_re[tlm.index(s, c, row)] - mean_re;
        x_im  = tlm.profile_im[tlm.index(s, c, row)] - mean_im;
        angle = -2.0 * lh_scene::PI * s * column / m;
        sum_re += x_re * $cos(angle) - x_im * $sin(angle);
        sum_im += x_re * $sin(angle) + x_im * $cos(angle);
      end
      power += sum_re * sum_re + sum_im * sum_im;
    end
    return power;
  endfunction

  // Every fourth symbol blank with clutter removal on. A blank symbol left in
  // the clutter mean would leave a residue on the other symbols of the
  // stationary row, which shows as ghosts at Doppler bins M/4, M/2 and 3M/4.
  task automatic test_blank_clutter();  /*verilator no_inline_task*/
    localparam int M = 128;
    localparam real GHOST_MARGIN_DB = 10.0;
    lh_scene scene;
    frame_rec f;
    int blank_count;
    int target_rows[$];
    int target_columns[$];
    int row;
    int column;
    int peak_row;
    int peak_column;
    real noise;
    real limit;
    real value;
    real fault;

    scene = new(21);
    scene.add_standard_targets();
    scene.marker_offset = MARKER_OFFSET;
    for (int m = 0; m < M; m += 4) scene.blank_symbols.push_back(m);
    scene.finish();
    start_block();
    model_clutter = 1'b1;
    cfg_extra[FCFG_CLUTTER_EN] = 1'b1;
    run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(M, 0, 0, 0);

    f = frames[0];
    blank_count = 0;
    for (int m = 0; m < M; m++) if (f.tlm.blank[m]) blank_count++;
    $display("model: %0d blank symbols of %0d", blank_count, M);
    if (blank_count != M / 4)
      fail($sformatf("model saw %0d blank symbols, expected %0d", blank_count, M / 4));
    if (!f.checked || f.ctx < 0) begin
      fail("frame has no map to check for ghosts");
      return;
    end

    // Moving targets in their nominal bins
    for (int p = 0; p < NUM_TARGETS; p++) begin
      target_rows.push_back(scene.expected_row(p, 0));
      target_columns.push_back(scene.expected_column(p, M));
      if (scene.velocity[p] == 0.0) continue;
      peak_row = target_rows[p];
      peak_column = target_columns[p];
      for (int dr = -PEAK_RADIUS; dr <= PEAK_RADIUS; dr++)
      for (int dd = -PEAK_RADIUS; dd <= PEAK_RADIUS; dd++) begin
        row = target_rows[p] + dr;
        column = (target_columns[p] + dd + M) % M;
        if (map_word(f.ctx, M, row, column) > map_word(f.ctx, M, peak_row, peak_column)) begin
          peak_row = row;
          peak_column = column;
        end
      end
      if (peak_row != target_rows[p] || peak_column != target_columns[p])
        fail($sformatf(
             "target %0d: peak at (%0d, %0d), nominal bin (%0d, %0d)",
             p,
             peak_row,
             peak_column,
             target_rows[p],
             target_columns[p]
             ));
    end

    // Ghost cells on the stationary row
    noise = f.tlm.noise_floor(target_rows, target_columns, NOISE_GUARD);
    limit = noise * 10.0 ** (GHOST_MARGIN_DB / 10.0);
    row   = target_rows[2];
    for (int quarter = 1; quarter < 4; quarter++) begin
      column = quarter * M / 4;
      value  = map_word(f.ctx, M, row, column);
      fault  = mean_fault_cell(f.tlm, row, column);
      $display(
          "ghost cell (%0d, %0d): %.2f dB over the noise floor, model %.2f dB, blanks in the mean %.2f dB",
          row, column, 10.0 * $log10(value / noise), 10.0 * $log10
          (f.tlm.map_cell(row, column) / noise), 10.0 * $log10(fault / noise));
      if (!(value < limit))
        fail($sformatf(
             "ghost at (%0d, %0d): %g, limit %g (noise %g + %.0f dB)",
             row,
             column,
             value,
             limit,
             noise,
             GHOST_MARGIN_DB
             ));
      if (!(fault > limit))
        fail($sformatf(
             "ghost check at (%0d, %0d) cannot fail: blanks in the mean give only %g, limit %g",
             row,
             column,
             fault,
             limit
             ));
    end
  endtask

  // A near reflector that clips the receive samples. Its range sidelobes bury
  // the 10 m target, so the reflector itself is checked instead.
  task automatic test_near();  /*verilator no_inline_task*/
    lh_scene scene;
    scene = new(17);
    scene.add_standard_targets();
    scene.add_near_reflector();
    scene.marker_offset = MARKER_OFFSET;
    scene.finish();
    model_targets = '{0, 2, 3};
    start_block();
    run_frames(scene, '{128}, '{0}, 1'b0, 1'b0);
    if (u_radio.clipped == 0) fail("near reflector scene did not clip");
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(128, 0, 0, 0);
  endtask

  // A short reference packet drops its symbol, a bad level masks one bin, and
  // each counts once in REF_ERRORS
  task automatic test_bad_ref();  /*verilator no_inline_task*/
    start_block();
    u_mapper_a.short_symbols = '{20, 97};
    u_mapper_a.bad_level_symbols = '{33};
    u_mapper_a.bad_level_bin = model_bad_bin;
    model_drops = '{20, 97};
    model_bad_levels = '{33};
    run_frames(standard_scene(19), '{128}, '{0}, 1'b0, 1'b0);
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(128, 2, 0, 3);
  endtask

  `include "dv/top/tests_gaps.svh"
  `include "dv/top/tests_reenable.svh"
  `include "tests_cfar.svh"
  `include "tests_errors.svh"
  `include "tests_ctrl.svh"
  `include "tests_probe.svh"
  `include "tests_start.svh"
  `include "tests_commit.svh"
  `include "tests_stop.svh"

  // Watchdog and test selection
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $display("watchdog: radio busy %0b, mapper busy %0b %0b, STATUS %h, %0d frames checked of %0d",
             u_radio.busy, u_mapper_a.busy, u_mapper_b.busy, status_word,
             frames.size() > 0 ? int'(frames[0].checked) : 0, frames.size());
    $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_scene_m128";
    test_label = test_name;
    void'($value$plusargs("name=%s", test_name));
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    $display("test %s", test_name);
    if ($test$plusargs("chan_en")) begin
      if (!MAP_EXPORT_EN) fail("+chan_en needs a build with the map export");
      model_chan_en = 1'b1;
      cfg_extra |= CFG_CHAN_EN;
    end
    if (CFAR_EN) $fclose($fopen($sformatf("%s/%s_cfar.list", outdir, test_name), "w"));
    case (test_label)
      "top_scene_m128": test_scene(128, 2);
      "top_scene_m512": test_scene(512, 2);
      "top_flen_change": test_flen_change();
      "top_reset": test_reset();
      "top_abort": test_abort();
      "top_late_ref": test_late_ref();
      "top_axi_error": test_axi_error();
      "top_masked": test_masked();
      "top_clutter": test_clutter();
      "top_near": test_near();
      "top_bad_ref": test_bad_ref();
      "top_blank_clutter": test_blank_clutter();
      "top_late_ref_max": test_late_ref_max();
      "top_frame_skip": test_frame_skip();
      "top_zero_scale_blank": test_zero_scale_blank();
      "top_abort_idle": test_abort_idle();
      "top_abort_start": test_abort_start();
      "top_abort_start_window": test_abort_start_window();
      "top_abort_bank": test_abort_bank();
      "top_abort_tokens": test_abort_tokens();
      "top_axi_error_tiles": test_axi_error_tiles();
      "top_axi_error_exports": test_axi_error_exports();
      "top_axi_error_rows": test_axi_error_rows();
      "top_skip_after_drops": test_skip_after_drops();
      "top_skip_full_store": test_skip_full_store();
      "top_reenable_pending": test_reenable_pending();
      "top_enable_release": test_enable_release();
      "top_enable_last_ref": test_enable_last_ref();
      "top_apb_reset": test_apb_reset();
      "top_drop_count": test_drop_count();
      "top_commit_start": test_commit_start();
      "top_drop_skew": test_drop_skew();
      "top_commit_abort": test_commit_abort();
      "top_commit_skew": test_commit_skew();
      "top_abort_skew": test_abort_skew();
      "top_apb_reset_err": test_apb_reset_err();
      "top_enable_clear_start": test_enable_clear_start();
      "top_enable_clear_first": test_enable_clear_first();
      "top_enable_clear_skew": test_enable_clear_skew();
      "top_commit_cancel": test_commit_cancel();
      "top_ctx_start": test_ctx_start();
      "top_base_start": test_base_start();
      "top_abort_stall": test_abort_stall();
      default: begin
        bit found;
        run_cfar_test(test_label, found);
        if (!found) fail($sformatf("unknown test %s", test_name));
      end
    endcase
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Port rules
  for (genvar c = 0; c < NUM_CH; c++) begin : g_rx_rules
    a_rx_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_tvalid[c] && !rx_tready[c] |=> rx_tvalid[c] && $stable(
        rx_tdata[c]
    ));
  end

  a_ref_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_tvalid && !ref_tready |=> ref_tvalid && $stable(
      {ref_tdata, ref_tlast, ref_tuser}
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> rx_tready == '0 && !ref_tready && !apb_pready && !axi_bready && !axi_rready);

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_tready, ref_tready, apb_pready, irq, axi_awvalid, axi_wvalid, axi_arvalid}
  ));
endmodule
