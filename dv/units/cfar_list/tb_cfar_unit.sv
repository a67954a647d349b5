// Detector unit with its gated core: isolated peaks through to the list in memory
module tb_cfar_unit;
  import lh_pkg::*;

  typedef struct {
    int row;
    int doppler;
    logic [CELL_W-1:0] power;
  } peak_t;

  typedef struct {
    int number;
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    logic headers_only;
    logic [SEQ_W-1:0] seq;
    logic [BIN_W-1:0] range_start;
    lh_cfar_cfg_t cfar;
    logic [ADDR_W-1:0] list_base;
    peak_t peaks[$];
  } frame_t;

  localparam logic signed [EXP_W-1:0] FRAME_EXP = 8'sd2;
  localparam int ROW_PAUSE = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint cycles = 0;

  always #5 clk = !clk;

  function automatic void fail(string message);
    $error("%0d: %s", cycles, message);
    errors++;
  endfunction

  // Knobs
  string test_name;
  int num_frames;
  int cell_valid_pct;
  int pause_pct;
  int force_pct;
  int test_en_pct;
  logic test_en;

  // Design
  logic frame_valid;
  logic frame_ready;
  lh_be_frame_t frame;
  logic cell_valid;
  logic cell_ready;
  logic [CELL_W-1:0] cell_data;
  lh_cell_tag_t cell_tag;
  logic [ADDR_W-1:0] list_base;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lh_frame_flags_t [NUM_CTX-1:0] ctx_flags;
  logic hdr_done;
  logic [CTX_W-1:0] hdr_done_ctx;
  logic overflow;
  logic [CTX_W-1:0] overflow_ctx;
  logic axi_err;
  logic [CTX_W-1:0] axi_err_ctx;
  logic gate_req;
  logic gate_en;
  logic gate_force;
  logic busy;

  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  lh_axi_req_t [NUM_WR_CLIENTS-1:0] wr_req;
  logic [NUM_WR_CLIENTS-1:0] w_valid;
  logic [NUM_WR_CLIENTS-1:0] w_ready;
  logic [NUM_WR_CLIENTS-1:0][AXI_DATA_W-1:0] w_data;
  logic [NUM_WR_CLIENTS-1:0] w_last;
  logic [NUM_WR_CLIENTS-1:0] b_valid;
  logic [NUM_WR_CLIENTS-1:0][1:0] b_resp;
  logic rd_req_ready;
  logic r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic outstanding;
  logic error_burst;

  logic awvalid;
  logic awready;
  logic wvalid;
  logic wready;
  logic wlast;
  logic bvalid;
  logic bready;
  logic arvalid;
  logic arready;
  logic rvalid;
  logic rready;
  logic rlast;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ID_W-1:0] bid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ID_W-1:0] rid;
  logic [ADDR_W-1:0] awaddr;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] awsize;
  logic [2:0] arsize;
  logic [1:0] awburst;
  logic [1:0] arburst;
  logic [1:0] bresp;
  logic [1:0] rresp;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  lh_cfar u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (test_en),
      .i_frame_valid (frame_valid),
      .o_frame_ready (frame_ready),
      .i_frame       (frame),
      .i_cell_valid  (cell_valid),
      .o_cell_ready  (cell_ready),
      .i_cell_data   (cell_data),
      .i_cell_tag    (cell_tag),
      .i_list_base   (list_base),
      .i_ctx_cfg     (ctx_cfg),
      .i_ctx_flags   (ctx_flags),
      .o_wr_req_valid(wr_req_valid[WR_CLIENT_LIST]),
      .i_wr_req_ready(wr_req_ready[WR_CLIENT_LIST]),
      .o_wr_req      (wr_req[WR_CLIENT_LIST]),
      .o_w_valid     (w_valid[WR_CLIENT_LIST]),
      .i_w_ready     (w_ready[WR_CLIENT_LIST]),
      .o_w_data      (w_data[WR_CLIENT_LIST]),
      .o_w_last      (w_last[WR_CLIENT_LIST]),
      .i_b_valid     (b_valid[WR_CLIENT_LIST]),
      .i_b_resp      (b_resp[WR_CLIENT_LIST]),
      .o_hdr_done    (hdr_done),
      .o_hdr_done_ctx(hdr_done_ctx),
      .o_overflow    (overflow),
      .o_overflow_ctx(overflow_ctx),
      .o_axi_err     (axi_err),
      .o_axi_err_ctx (axi_err_ctx),
      .o_gate_req    (gate_req),
      .i_gate_en     (gate_en),
      .o_busy        (busy)
  );

  // Control returns the request or its debug force. The test enable goes to
  // the unit alone and opens the gate behind it, and it changes at random
  // points of the traffic.
  assign gate_en = gate_req || gate_force;

  always @(posedge clk) begin
    gate_force <= ($urandom_range(99, 0) < force_pct);
    if ($urandom_range(999, 0) < 4) test_en <= ($urandom_range(99, 0) < test_en_pct);
  end

  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_quiet
    if (client != WR_CLIENT_LIST) begin : g_other
      assign wr_req_valid[client] = 1'b0;
      assign wr_req[client] = '0;
      assign w_valid[client] = 1'b0;
      assign w_data[client] = '0;
      assign w_last[client] = 1'b0;
    end
  end

  lh_axi_mst u_mst (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_req_valid(wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req      (wr_req),
      .i_w_valid     (w_valid),
      .o_w_ready     (w_ready),
      .i_w_data      (w_data),
      .i_w_last      (w_last),
      .o_b_valid     (b_valid),
      .o_b_resp      (b_resp),
      .i_rd_req_valid(1'b0),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req      ('0),
      .o_r_valid     (r_valid),
      .o_r_data      (r_data),
      .o_r_resp      (r_resp),
      .o_r_last      (r_last),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .o_outstanding (outstanding),
      .o_error_burst (error_burst)
  );

  lh_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  function automatic int m_of(lh_flen_e flen);
    return (flen == FLEN_128) ? 128 : (flen == FLEN_256) ? 256 : 512;
  endfunction

  function automatic logic [ADDR_W-1:0] hdr_addr(frame_t f);
    return f.list_base + ADDR_W'(f.ctx) * 40'h8000;
  endfunction

  function automatic logic [31:0] stored_word(logic [ADDR_W-1:0] addr, int word);
    logic [AXI_DATA_W-1:0] beat;
    beat = u_mem.peek(64'(addr + ADDR_W'(16 * (word / 4))));
    return beat[32*(word%4)+:32];
  endfunction

  // With both scales at zero every nonzero cell passes the range and Doppler
  // tests, so an isolated nonzero cell is a detection exactly when its row
  // passes the row test. Its training cells are all zero.
  function automatic void expected_list(frame_t f, ref peak_t kept[$]);
    kept.delete();
    foreach (f.peaks[index]) begin
      if (f.peaks[index].row >= int'(f.cfar.min_range) && f.peaks[index].row <= int'(f.cfar.max_range))
        kept.push_back(f.peaks[index]);
    end
  endfunction

  // Frame source: a record, then every cell with pauses between rows
  frame_t sent[$];
  frame_t pending_records[$];
  frame_t current;
  logic [CELL_W-1:0] cells[$];
  int cell_pos;
  int cell_total;
  int pause_left;
  int frames_done;
  longint gate_cycles;
  longint idle_gate_cycles;
  int pauses_gated;
  int pauses_seen;
  int overflow_pulses;

  function automatic lh_be_frame_t record_of(frame_t f);
    return '{ctx: f.ctx, flen: f.flen, frame_exp: FRAME_EXP, headers_only: f.headers_only};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid  <= 1'b0;
      frame_valid <= 1'b0;
      cell_total = 0;
      cell_pos   = 0;
      pause_left = 0;
    end else begin
      if (frame_valid && frame_ready) begin
        int m;
        current = pending_records.pop_front();
        m = m_of(current.flen);
        cell_pos = 0;
        cell_total = current.headers_only ? 0 : 256 * m;
        cells.delete();
        for (int index = 0; index < cell_total; index++) cells.push_back('0);
        foreach (current.peaks[index])
        cells[current.peaks[index].row*m+current.peaks[index].doppler] = current.peaks[index].power;
      end
      if (cell_valid && cell_ready) begin
        cell_pos++;
        if (cell_pos < cell_total && cell_pos % m_of(
                current.flen
            ) == 0 && $urandom_range(
                99, 0
            ) < pause_pct)
          pause_left = ROW_PAUSE;
      end

      // A long pause lets the core finish its work, so the gate must close
      if (pause_left == 1) begin
        pauses_seen++;
        if (!gate_req) pauses_gated++;
      end

      frame_valid <= 1'b0;
      if (pending_records.size() > 0 && cell_pos == cell_total && !(frame_valid && frame_ready)) begin
        frame_valid <= 1'b1;
        frame <= record_of(pending_records[0]);
      end

      if (!(cell_valid && !cell_ready)) begin
        cell_valid <= 1'b0;
        if (pause_left > 0) begin
          pause_left--;
        end else if (cell_pos < cell_total && $urandom_range(99, 0) < cell_valid_pct) begin
          int m;
          m = m_of(current.flen);
          cell_valid <= 1'b1;
          cell_data <= cells[cell_pos];
          cell_tag <= '{
              ctx: current.ctx,
              bin: RANGE_W'(cell_pos / m),
              doppler: SYM_W'(cell_pos % m),
              row_last: (cell_pos % m) == m - 1,
              frame_last: cell_pos == cell_total - 1
          };
        end
      end
    end
  end

  // Gate use, and the list of each frame once its final header is acknowledged
  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (gate_en || test_en) gate_cycles++;
      if (gate_req && !busy) idle_gate_cycles++;
      if (overflow) overflow_pulses++;
      if (axi_err) fail("error pulse without an error response");
      if (hdr_done) check_frame();
    end
  end

  function automatic void check_frame();
    frame_t f;
    peak_t kept[$];
    int written;
    logic [31:0] flags;
    if (sent.size() == 0) begin
      fail("header done with no frame outstanding");
      return;
    end
    f = sent.pop_front();
    expected_list(f, kept);
    written = (kept.size() < int'(f.cfar.det_cap)) ? kept.size() : int'(f.cfar.det_cap);
    flags = 32'h1 | (f.headers_only ? 32'h8 : 32'h0) |
        (kept.size() > int'(f.cfar.det_cap) ? 32'h10 : 32'h0);
    if (hdr_done_ctx != f.ctx)
      fail($sformatf("frame %0d: header done for context %0d", f.number, hdr_done_ctx));
    for (int word = 0; word < 16; word++) begin
      logic [31:0] expected;
      case (word)
        0: expected = 32'h5444_484C;
        1: expected = f.seq;
        2: expected = 32'(written);
        3: expected = flags;
        4: expected = 32'(f.cfar.det_cap);
        5: expected = 32'(m_of(f.flen));
        6: expected = 32'(f.range_start);
        7: expected = 32'(f.ctx);
        8: expected = 32'(kept.size());
        default: expected = 32'h0;
      endcase
      if (stored_word(hdr_addr(f), word) != expected)
        fail($sformatf(
             "frame %0d header word %0d: %h, expected %h",
             f.number,
             word,
             stored_word(
                 hdr_addr(f), word
             ),
             expected
             ));
    end
    for (int index = 0; index < written; index++) begin
      logic [AXI_DATA_W-1:0] expected;
      logic [AXI_DATA_W-1:0] stored;
      expected = {
        32'h0, 32'h0, kept[index].power, 7'h0, 9'(kept[index].doppler), 8'h0, 8'(kept[index].row)
      };
      stored = u_mem.peek(64'(hdr_addr(f) + 40'd64 + ADDR_W'(16 * index)));
      if (stored != expected)
        fail($sformatf("frame %0d entry %0d: %h, expected %h", f.number, index, stored, expected));
    end
    if (overflow_pulses != (kept.size() > int'(f.cfar.det_cap) ? 1 : 0))
      fail($sformatf("frame %0d: %0d overflow pulses", f.number, overflow_pulses));
    overflow_pulses = 0;
    frames_done++;
  endfunction

  // Peaks at least 7 rows and 13 Doppler bins from each other, so no peak
  // falls in another's neighbourhood or training cells
  task automatic queue_frame(int number);
    frame_t f;
    int m;
    int count;
    f.number = number;
    f.ctx = CTX_W'(number % NUM_CTX);
    f.flen = (test_name == "m256") ? FLEN_256 : FLEN_128;
    f.headers_only = (number % 4 == 3);
    f.seq = $urandom;
    f.range_start = BIN_W'($urandom_range(RANGE_START_MAX, 0));
    f.list_base = list_base;
    f.cfar = '{
        os_mode: 1'($urandom_range(1, 0)),
        k: 5'd1,
        guard_r: 2'($urandom_range(2, 0)),
        train_r: 3'($urandom_range(4, 1)),
        guard_d: 3'($urandom_range(4, 0)),
        train_d: 4'($urandom_range(8, 1)),
        alpha_r: '0,
        alpha_d: '0,
        min_range: 8'($urandom_range(20, 0)),
        max_range: 8'($urandom_range(255, 230)),
        det_cap: DET_CAP_W'($urandom_range(80, 1))
    };
    m = m_of(f.flen);
    count = f.headers_only ? 0 : $urandom_range(60, 0);
    for (int row = $urandom_range(6, 0); row < 256 && f.peaks.size() < count; row += 7) begin
      for (
          int doppler = $urandom_range(12, 0);
          doppler < m - 13 && f.peaks.size() < count;
          doppler += $urandom_range(40, 13)
      ) begin
        peak_t p;
        if ($urandom_range(2, 0) != 0) continue;
        p.row = row;
        p.doppler = doppler;
        p.power = {1'b0, 8'($urandom_range(170, 150)), 23'($urandom)};
        f.peaks.push_back(p);
      end
    end

    while (sent.size() > 1) @(posedge clk);
    ctx_cfg[f.ctx].seq = f.seq;
    ctx_cfg[f.ctx].range_start = f.range_start;
    ctx_cfg[f.ctx].cfar = f.cfar;
    ctx_flags[f.ctx] = lh_frame_flags_t'(f.headers_only ? 32'h8 : 32'h0);
    sent.push_back(f);
    pending_records.push_back(f);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "m128";
    num_frames = 5;
    cell_valid_pct = 100;
    pause_pct = 5;
    force_pct = 0;
    test_en_pct = 0;
    test_en = 1'b0;
    frames_done = 0;
    ctx_cfg = '0;
    ctx_flags = '0;
    list_base = {8'($urandom_range(254, 1)), 20'($urandom), 12'h0};
    u_mem.set_latency(4, 60);
    case (test_name)
      "m128":  ;
      "m256": begin
        num_frames = 3;
        cell_valid_pct = 60;
      end
      "forced": begin
        force_pct = 30;
        cell_valid_pct = 80;
      end
      "test_en": begin
        num_frames  = 4;
        test_en_pct = 50;
        force_pct   = 20;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int number = 0; number < num_frames; number++) queue_frame(number);
    while (frames_done < num_frames) @(posedge clk);
    repeat (50) @(posedge clk);

    if (busy) fail("busy after the last frame");
    if (gate_req) fail("gate requested after the last frame");
    if (idle_gate_cycles > 0)
      fail($sformatf("gate requested in %0d idle cycles", idle_gate_cycles));
    if (test_en_pct == 0 && force_pct == 0 && pauses_gated != pauses_seen)
      fail($sformatf(
           "gate open at the end of %0d of %0d row pauses", pauses_seen - pauses_gated, pauses_seen
           ));
    if (test_en_pct == 0 && force_pct == 0 && gate_cycles >= cycles)
      fail("gate enabled in every cycle");
    $display("%0d frames in %0d cycles, gate enabled in %0d, %0d row pauses", frames_done, cycles,
             gate_cycles, pauses_seen);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_cfar_unit: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_cfar_unit: cycle watchdog");
  end

endmodule
