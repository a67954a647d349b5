// Detector and detection list through the master port into the memory model
module tb_cfar;
  import lh_pkg::*;

  `include "lh_cfar_model.svh"
  `include "tb_cfar_frame.svh"

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_DATA_W-1:0] data[$];
    longint grant_cycle;
    longint b_cycle;
    logic [1:0] resp;
  } seen_burst_t;

  localparam int ERR_NONE = 0;
  localparam int ERR_ENTRY = 1;
  localparam int ERR_OPEN = 2;
  localparam int ERR_CLOSE = 3;

  localparam int FEED_RANDOM = 0;
  localparam int FEED_BACK_TO_BACK = 1;
  localparam int FEED_FULL_RATE = 2;

  localparam int FLAG_HEADERS_ONLY = 3;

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
  string dump_name;
  string outdir;
  string case_paths[$];
  int num_frames;
  int flen_choice;
  int mode_choice;
  int style_choice;
  int headers_only_pct;
  int error_pct;
  int cell_valid_pct;
  int frame_valid_pct;
  int feed;
  int gate_force_pct;
  int test_en_pct;
  int cap_plan;
  int dump_limit;
  bit limits_plan;
  bit reset_test;
  bit measure_tail;

  // Design
  logic test_en;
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

  assign gate_en = gate_force || gate_req;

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

  // The other write clients stay quiet
  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_quiet
    if (client != WR_CLIENT_LIST) begin : g_tie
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

  function automatic logic [31:0] lane(logic [AXI_DATA_W-1:0] beat, int index);
    return beat[32*index+:32];
  endfunction

  function automatic lh_be_frame_t record_of(cfar_frame f);
    return '{ctx: f.ctx, flen: f.flen, frame_exp: f.frame_exp, headers_only: f.headers_only};
  endfunction

  // Frame source
  cfar_frame pending[$];
  cfar_frame sent[$];
  cfar_frame current;
  int cell_pos;
  int cell_total;
  int frames_done;
  int frames_taken;
  longint last_cell_cycle;
  longint record_cycle;
  longint cells_taken;
  longint cell_stall_cycles;
  longint first_cell_stalls;
  longint gate_cycles;
  longint busy_cycles;
  longint tail_cycles;

  // Cell and record for cycles without valid, so a transfer taken without
  // valid shows up in the list
  function automatic void drive_junk_cell();
    cell_data <= $urandom;
    cell_tag  <= lh_cell_tag_t'($urandom);
  endfunction

  function automatic void arm_errors(cfar_frame f);
    int entries;
    entries = (f.found() < int'(f.cfg.det_cap)) ? f.found() : int'(f.cfg.det_cap);
    case (f.error_kind)
      ERR_ENTRY: begin
        if (entries > 0) begin
          int entry;
          entry = $urandom_range(entries - 1, 0);
          u_mem.add_error_range(64'(f.region) + 64 + 16 * entry, 64'(f.region) + 80 + 16 * entry,
                                AXI_RESP_SLVERR, 1'b1, 1'b0);
        end
      end
      ERR_OPEN:
      u_mem.add_error_range(64'(f.region), 64'(f.region) + 64, AXI_RESP_DECERR, 1'b1, 1'b0);
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      cell_total = 0;
      cell_pos   = 0;
      drive_junk_cell();
      frame_valid <= (pending.size() > 0);
      frame <= (pending.size() > 0) ? record_of(pending[0]) : lh_be_frame_t'($urandom);
    end else begin
      if (frame_valid && frame_ready) begin
        current = pending.pop_front();
        arm_errors(current);
        cell_pos = 0;
        cell_total = current.headers_only ? 0 : RANGE_BINS * current.m;
        record_cycle = cycles;
        if (gate_force_pct > 0 || test_en_pct > 0)
          $display(
              "%0d: frame %0d taken, clock gate forced %0d, test enable %0d",
              cycles,
              current.number,
              current.gate_force,
              current.test_en
          );
        frames_taken++;
      end
      if (cell_valid && cell_ready) begin
        cell_pos++;
        cells_taken++;
        last_cell_cycle = cycles;
      end
      if (cell_valid && !cell_ready) begin
        cell_stall_cycles++;
        if (cell_pos == 0) first_cell_stalls++;
        if (feed != FEED_RANDOM && cell_stall_cycles <= 8)
          $display(
              "%0d: cell ready low at row %0d Doppler %0d of frame %0d",
              cycles,
              cell_pos / current.m,
              cell_pos % current.m,
              current.number
          );
      end

      // Next record once the cells of the last one have all gone
      frame_valid <= 1'b0;
      frame <= lh_be_frame_t'($urandom);
      if (pending.size() > 0 && cell_pos == cell_total && !(frame_valid && frame_ready) &&
          $urandom_range(
              99, 0
          ) < frame_valid_pct) begin
        frame_valid <= 1'b1;
        frame <= record_of(pending[0]);
        gate_force <= pending[0].gate_force;
        test_en <= pending[0].test_en;
      end

      // Cells: random valid, every cycle, or rows of M every 4M cycles
      cell_valid <= 1'b0;
      drive_junk_cell();
      if (cell_pos < cell_total) begin
        bit offer;
        case (feed)
          FEED_BACK_TO_BACK: offer = 1'b1;
          FEED_FULL_RATE:
          offer = (cycles >= record_cycle + longint'(cell_pos / current.m * 4 * current.m));
          default: offer = ($urandom_range(99, 0) < cell_valid_pct);
        endcase
        if (offer) begin
          int m;
          m = current.m;
          cell_valid <= 1'b1;
          cell_data <= current.cells[cell_pos];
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

  // Client-side monitor: every burst of the list writer, its beats and response
  seen_burst_t seen[$];
  int w_index;
  int b_index;
  int frame_first;
  int err_pulses;
  int overflow_pulses;
  bit w_in_burst;

  // Per-frame state for the cap assertion
  int entry_beats_r;
  int cap_r;
  logic [31:0] final_found_r;
  logic [31:0] final_cap_r;
  logic final_overflow_r;
  int overflow_pulses_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen.delete();
      w_index = 0;
      b_index = 0;
      frame_first = 0;
      err_pulses = 0;
      overflow_pulses = 0;
      w_in_burst = 1'b0;
      entry_beats_r <= 0;
      overflow_pulses_r <= 0;
    end else begin
      cycles++;
      if (gate_en || test_en) gate_cycles++;
      if (busy) busy_cycles++;

      if (wr_req_valid[WR_CLIENT_LIST] && wr_req_ready[WR_CLIENT_LIST]) begin
        seen_burst_t burst;
        burst.addr = wr_req[WR_CLIENT_LIST].addr;
        burst.len = wr_req[WR_CLIENT_LIST].len;
        burst.grant_cycle = cycles;
        burst.b_cycle = -1;
        burst.resp = '0;
        seen.push_back(burst);
        if (sent.size() == 0) fail("list burst with no frame taken");
        if (burst.len > 15) fail($sformatf("list burst of %0d beats", int'(burst.len) + 1));
        if (int'(burst.addr[11:0]) + 16 * (int'(burst.len) + 1) > 4096)
          fail($sformatf("list burst at %h crosses 4 KB", burst.addr));
      end

      // Beats follow their grant with no gap, inside the frame's own region
      if (w_in_burst && !w_valid[WR_CLIENT_LIST]) fail("gap in the W beats of a list burst");
      if (w_valid[WR_CLIENT_LIST] && w_ready[WR_CLIENT_LIST]) begin
        if (w_index >= seen.size()) begin
          fail("W beat before its grant");
        end else begin
          logic [ADDR_W-1:0] addr;
          addr = seen[w_index].addr + ADDR_W'(16 * seen[w_index].data.size());
          seen[w_index].data.push_back(w_data[WR_CLIENT_LIST]);
          w_in_burst = !w_last[WR_CLIENT_LIST];
          if (sent.size() > 0) begin
            cfar_frame f;
            f = sent[0];
            if (addr < f.region || addr >= f.region + 64 + 16 * ADDR_W'(f.cfg.det_cap))
              fail($sformatf(
                   "frame %0d: list write at %h outside %h + 64 + %0d x 16",
                   f.number,
                   addr,
                   f.region,
                   f.cfg.det_cap
                   ));
            if (addr >= f.region + 64) entry_beats_r <= entry_beats_r + 1;
            if (addr == f.region && w_index > frame_first) begin
              final_overflow_r <= w_data[WR_CLIENT_LIST][96+4];
            end
            if (addr == f.region + 16 && w_index > frame_first)
              final_cap_r <= lane(w_data[WR_CLIENT_LIST], 0);
            if (addr == f.region + 32 && w_index > frame_first)
              final_found_r <= lane(w_data[WR_CLIENT_LIST], 0);
          end
          if (w_last[WR_CLIENT_LIST]) begin
            if (seen[w_index].data.size() != int'(seen[w_index].len) + 1)
              fail($sformatf(
                   "burst at %h: %0d beats for len %0d",
                   seen[w_index].addr,
                   seen[w_index].data.size(),
                   seen[w_index].len
                   ));
            w_index++;
          end else if (seen[w_index].data.size() > int'(seen[w_index].len)) begin
            fail($sformatf("burst at %h: no WLAST on its last beat", seen[w_index].addr));
          end
        end
      end

      if (b_valid[WR_CLIENT_LIST]) begin
        if (b_index >= w_index) begin
          fail("B before the burst was sent");
        end else begin
          seen[b_index].b_cycle = cycles;
          seen[b_index].resp = b_resp[WR_CLIENT_LIST];
          b_index++;
        end
      end

      if (axi_err) begin
        err_pulses++;
        if (sent.size() == 0) fail("error pulse with no frame");
        else if (axi_err_ctx != sent[0].ctx)
          fail($sformatf(
               "error pulse for context %0d during a frame of context %0d", axi_err_ctx, sent[0].ctx
               ));
      end
      if (overflow) begin
        overflow_pulses++;
        overflow_pulses_r <= overflow_pulses_r + 1;
        if (sent.size() == 0) fail("overflow pulse with no frame");
        else if (overflow_ctx != sent[0].ctx)
          fail($sformatf(
               "overflow pulse for context %0d during a frame of context %0d",
               overflow_ctx,
               sent[0].ctx
               ));
      end
      if (hdr_done) begin
        check_frame();
        entry_beats_r <= 0;
        overflow_pulses_r <= 0;
      end
    end
  end

  // Everything one frame wrote, checked when its final header is acknowledged
  function automatic void check_frame();
    cfar_frame f;
    int last;
    int entries;
    int next_entry;
    int failed;
    int data_errors;
    bit axi_error;
    longint entries_last_b;
    logic [31:0] open_words[16];
    logic [31:0] final_words[16];
    logic [31:0] flags;
    if (sent.size() == 0) begin
      fail("header done with no frame outstanding");
      return;
    end
    f = sent.pop_front();
    last = seen.size() - 1;
    entries = (f.found() < int'(f.cfg.det_cap)) ? f.found() : int'(f.cfg.det_cap);
    if (hdr_done_ctx != f.ctx)
      fail($sformatf("frame %0d: header done for context %0d", f.number, hdr_done_ctx));
    if (last <= frame_first) begin
      fail($sformatf(
           "frame %0d: %0d bursts, fewer than two headers", f.number, last - frame_first + 1));
      frame_first = seen.size();
      return;
    end
    if (b_index != seen.size()) fail($sformatf("frame %0d: done before every B", f.number));

    // Opening header first, nothing else until its response
    if (seen[frame_first].addr != f.region || seen[frame_first].len != 3)
      fail($sformatf(
           "frame %0d: first burst at %h len %0d, expected the header at %h",
           f.number,
           seen[frame_first].addr,
           seen[frame_first].len,
           f.region
           ));
    if (seen[frame_first+1].grant_cycle <= seen[frame_first].b_cycle)
      fail($sformatf("frame %0d: burst granted before the opening header's response", f.number));

    // Entries in order, contiguous from offset 64, with the model's words
    axi_error = seen[frame_first].resp[1];
    failed = int'(seen[frame_first].resp[1]);
    entries_last_b = seen[frame_first].b_cycle;
    next_entry = 0;
    data_errors = 0;
    for (int index = frame_first + 1; index < last; index++) begin
      seen_burst_t burst;
      burst = seen[index];
      if (burst.addr != f.region + 64 + 16 * ADDR_W'(next_entry)) begin
        fail($sformatf(
             "frame %0d: entry burst at %h, expected entry %0d at %h",
             f.number,
             burst.addr,
             next_entry,
             f.region + 64 + 16 * ADDR_W'(next_entry)
             ));
        break;
      end
      if (burst.b_cycle > entries_last_b) entries_last_b = burst.b_cycle;
      if (burst.resp[1]) begin
        axi_error = 1'b1;
        failed++;
      end
      foreach (burst.data[beat]) begin
        logic [31:0] expected[4];
        logic [AXI_DATA_W-1:0] stored;
        if (next_entry >= f.found()) begin
          if (data_errors++ < 8)
            fail($sformatf(
                 "frame %0d: entry %0d beyond the %0d detections", f.number, next_entry, f.found()
                 ));
          next_entry++;
          continue;
        end
        lh_cfar_model::entry_words(f.dets[next_entry], expected);
        stored = u_mem.peek(64'(burst.addr) + 64'(16 * beat));
        for (int word = 0; word < 4; word++) begin
          if (lane(burst.data[beat], word) != expected[word] && data_errors++ < 8)
            fail($sformatf(
                 "frame %0d entry %0d word %0d: sent %h, expected %h (row %0d Doppler %0d)",
                 f.number,
                 next_entry,
                 word,
                 lane(
                     burst.data[beat], word
                 ),
                 expected[word],
                 f.dets[next_entry].row,
                 f.dets[next_entry].doppler
                 ));
          if (!burst.resp[1] && lane(stored, word) != expected[word] && data_errors++ < 8)
            fail($sformatf(
                 "frame %0d entry %0d word %0d: memory holds %h",
                 f.number,
                 next_entry,
                 word,
                 lane(
                     stored, word
                 )
                 ));
        end
        next_entry++;
      end
    end
    if (next_entry != entries)
      fail($sformatf(
           "frame %0d: %0d entries written, expected %0d of %0d detections (cap %0d)",
           f.number,
           next_entry,
           entries,
           f.found(),
           f.cfg.det_cap
           ));

    // Final header after every entry's response
    if (seen[last].addr != f.region || seen[last].len != 3)
      fail($sformatf(
           "frame %0d: last burst at %h len %0d, expected the header at %h",
           f.number,
           seen[last].addr,
           seen[last].len,
           f.region
           ));
    if (seen[last].grant_cycle <= entries_last_b)
      fail($sformatf("frame %0d: final header granted before the last entry response", f.number));
    if (seen[last].b_cycle < 0 || seen[last].b_cycle > cycles)
      fail($sformatf("frame %0d: done before the final header response", f.number));
    else if (cycles - seen[last].b_cycle > 2)
      fail($sformatf(
           "frame %0d: done %0d cycles after the final header response",
           f.number,
           cycles - seen[last].b_cycle
           ));
    if (seen[last].resp[1]) failed++;

    // Header words as sent and as stored
    flags = f.ctx_flags | (axi_error ? lh_cfar_model::FLAG_AXI_ERROR : 32'h0) |
        (f.headers_only ? lh_cfar_model::FLAG_HEADERS_ONLY : 32'h0);
    lh_cfar_model::header_words(f.dets, f.m, f.cfg, f.seq, flags, int'(f.range_start), int'(f.ctx),
                                1'b0, open_words);
    lh_cfar_model::header_words(f.dets, f.m, f.cfg, f.seq, flags, int'(f.range_start), int'(f.ctx),
                                1'b1, final_words);
    {open_words[13], open_words[12]} = f.stamp;
    {final_words[13], final_words[12]} = f.stamp;
    for (int word = 0; word < 16; word++) begin
      logic [31:0] sent_open;
      logic [31:0] sent_final;
      logic [31:0] stored;
      sent_open = (seen[frame_first].data.size() == 4) ?
          lane(seen[frame_first].data[word/4], word % 4) : 32'hX;
      sent_final = (seen[last].data.size() == 4) ? lane(seen[last].data[word/4], word % 4) : 32'hX;
      stored = lane(u_mem.peek(64'(f.region) + 64'(16 * (word / 4))), word % 4);
      if (sent_open !== open_words[word])
        fail($sformatf(
             "frame %0d opening header word %0d: %h, expected %h",
             f.number,
             word,
             sent_open,
             open_words[word]
             ));
      if (sent_final !== final_words[word])
        fail($sformatf(
             "frame %0d final header word %0d: %h, expected %h",
             f.number,
             word,
             sent_final,
             final_words[word]
             ));
      if (!seen[last].resp[1] && stored != final_words[word])
        fail($sformatf("frame %0d: stored header word %0d is %h", f.number, word, stored));
    end

    // One error pulse per failed burst, one overflow pulse per overflowing frame
    if (err_pulses != failed)
      fail($sformatf(
           "frame %0d: %0d error pulses for %0d failed bursts", f.number, err_pulses, failed));
    if (f.error_kind != ERR_NONE && failed == 0 && !(f.error_kind == ERR_ENTRY && entries == 0))
      fail($sformatf("frame %0d: injected error not seen", f.number));
    if (overflow_pulses != ((f.found() > int'(f.cfg.det_cap)) ? 1 : 0))
      fail($sformatf(
           "frame %0d: %0d overflow pulses for %0d detections and cap %0d",
           f.number,
           overflow_pulses,
           f.found(),
           f.cfg.det_cap
           ));

    // Hand-written detections of a case file agree with the model
    if (f.case_found >= 0) begin
      if (f.case_found != f.found())
        fail($sformatf("case: model finds %0d, file lists %0d", f.found(), f.case_found));
      foreach (f.dets[index]) begin
        logic [31:0] expected[4];
        lh_cfar_model::entry_words(f.dets[index], expected);
        for (int word = 0; word < 4; word++)
        if (4 * index + word < f.case_dets.size() && f.case_dets[4*index+word] != expected[word])
          fail($sformatf(
               "case: model detection %0d word %0d %h, file has %h",
               index,
               word,
               expected[word],
               f.case_dets[4*index+word]
               ));
      end
    end

    if (f.m == M_MAX && !f.headers_only && cycles - last_cell_cycle > tail_cycles)
      tail_cycles = cycles - last_cell_cycle;
    $display(
        "%0d: frame %0d context %0d M %0d mode %0d: %0d detections, cap %0d, %0d bursts, %0d failed",
        cycles, f.number, f.ctx, f.m, f.cfg.os_mode, f.found(), f.cfg.det_cap,
        last - frame_first + 1, failed);

    err_pulses = 0;
    overflow_pulses = 0;
    frame_first = seen.size();
    u_mem.clear_error_ranges();
    frames_done++;
  endfunction

  // The final-header error is armed once the opening header has its response
  int close_error_frame = -1;

  always @(posedge clk) begin
    if (rst_n && sent.size() > 0 && sent[0].error_kind == ERR_CLOSE &&
        sent[0].number != close_error_frame && seen.size() > frame_first &&
        seen[frame_first].b_cycle > 0) begin
      u_mem.add_error_range(64'(sent[0].region), 64'(sent[0].region) + 64, AXI_RESP_SLVERR, 1'b1,
                            1'b0);
      close_error_frame = sent[0].number;
    end
  end

  // Settings and map of a frame
  int dumped;
  int dump_list_fd;

  function automatic lh_cfar_cfg_t random_cfg(bit os_mode);
    lh_cfar_cfg_t cfg;
    int scale_r;
    int scale_d;
    int scales[8] = '{0, 1, 2, 3, 4, 6, 8, 16};
    cfg.os_mode = os_mode;
    cfg.guard_r = 2'($urandom_range(GUARD_R_MAX, 0));
    cfg.train_r = 3'($urandom_range(TRAIN_R_MAX, 1));
    cfg.guard_d = 3'($urandom_range(GUARD_D_MAX, 0));
    cfg.train_d = 4'($urandom_range(TRAIN_D_MAX, 1));
    cfg.k = 5'($urandom_range(2 * int'(cfg.train_d), 1));
    scale_r = scales[$urandom_range(7, 1)];
    scale_d = scales[$urandom_range(7, 1)];
    if ($urandom_range(9, 0) == 0) scale_r = 0;
    if ($urandom_range(9, 0) == 0) scale_d = 0;
    cfg.alpha_r = ALPHA_W'(256 * scale_r / (2 * int'(cfg.train_r)));
    cfg.alpha_d = os_mode ? ALPHA_W'(256 * scale_d) : ALPHA_W'(256 * scale_d / (2 * int'(cfg.train_d)));
    cfg.min_range = 8'h00;
    cfg.max_range = 8'hFF;
    if ($urandom_range(3, 0) == 0) begin
      cfg.min_range = RANGE_W'($urandom_range(40, 0));
      cfg.max_range = RANGE_W'($urandom_range(255, 200));
    end
    cfg.det_cap = DET_CAP_W'($urandom_range(DET_CAP_MAX, 1));
    if ($urandom_range(1, 0) == 0) cfg.det_cap = DET_CAP_RESET;
    return cfg;
  endfunction

  // Settings at their limits, one set per frame
  function automatic void limit_cfg(cfar_frame f, int step);
    lh_cfar_cfg_t cfg;
    cfg = random_cfg(step % 2 == 1);
    case (step % 10)
      0: begin
        cfg.guard_r = 0;
        cfg.train_r = 1;
        cfg.guard_d = 0;
        cfg.train_d = 1;
        cfg.k = 1;
      end
      1: begin
        cfg.guard_r = 2;
        cfg.train_r = 4;
        cfg.guard_d = 4;
        cfg.train_d = 8;
        cfg.k = 16;
      end
      2: begin
        cfg.guard_r = 0;
        cfg.train_r = 4;
        cfg.guard_d = 4;
        cfg.train_d = 1;
        cfg.k = 2;
      end
      3: begin
        cfg.guard_r = 2;
        cfg.train_r = 1;
        cfg.guard_d = 0;
        cfg.train_d = 8;
        cfg.k = 1;
      end
      4: begin
        cfg.min_range = 255;
        cfg.max_range = 255;
        cfg.alpha_r   = 0;
        cfg.alpha_d   = 0;
      end
      5: begin
        cfg.min_range = 0;
        cfg.max_range = 0;
        cfg.alpha_r = 0;
        cfg.alpha_d = 0;
        cfg.train_d = 8;
        cfg.k = 16;
      end
      6: begin
        cfg.min_range = 200;
        cfg.max_range = 100;
        cfg.alpha_r   = 0;
        cfg.alpha_d   = 0;
      end
      7: begin
        cfg.alpha_r = 16'hFFFF;
        cfg.alpha_d = 16'hFFFF;
        cfg.det_cap = 1;
      end
      8: begin
        cfg.alpha_r   = 0;
        cfg.alpha_d   = 0;
        cfg.min_range = 0;
        cfg.max_range = 255;
        cfg.det_cap   = DET_CAP_W'(DET_CAP_MAX);
      end
      default: begin
        cfg.guard_r = 1;
        cfg.train_r = 2;
        cfg.det_cap = DET_CAP_W'(DET_CAP_MAX);
      end
    endcase
    f.cfg = cfg;

    // Frame exponents at both ends: large cells, and cells whose fixed-point
    // form loses bits below 2^0
    if (step % 10 == 7) f.frame_exp = 8'sd34;
    if (step % 10 == 9) f.frame_exp = -8'sd70;
  endfunction

  task automatic queue_frame(int number);
    cfar_frame f;
    int style;
    f = new();
    f.number = number;
    f.ctx = CTX_W'(number % NUM_CTX);
    case (flen_choice)
      0: f.set_flen(FLEN_128);
      1: f.set_flen(FLEN_256);
      2: f.set_flen(FLEN_512);
      default: f.set_flen(lh_flen_e'($urandom_range(2, 0)));
    endcase
    f.frame_exp = EXP_W'($urandom_range(30, 0) - 10);
    f.headers_only = ($urandom_range(99, 0) < headers_only_pct);
    f.seq = $urandom;
    f.stamp = {$urandom, $urandom};
    f.range_start = BIN_W'($urandom_range(RANGE_START_MAX, 0));
    f.ctx_flags = 32'h1 | ($urandom_range(3, 0) == 0 ? 32'h4 : 32'h0) |
        (f.headers_only && $urandom_range(1, 0) == 1 ? 32'h2 : 32'h0);
    f.gate_force = ($urandom_range(99, 0) < gate_force_pct);
    f.test_en = ($urandom_range(99, 0) < test_en_pct);
    f.cfg = random_cfg((mode_choice < 0) ? 1'($urandom_range(1, 0)) : 1'(mode_choice));
    if (limits_plan) limit_cfg(f, number);
    f.error_kind = ERR_NONE;
    if ($urandom_range(99, 0) < error_pct)
      f.error_kind = f.headers_only ? $urandom_range(
          ERR_CLOSE, ERR_OPEN
      ) : $urandom_range(
          ERR_CLOSE, ERR_ENTRY
      );

    // Many entries for the frames that see the reset
    if (reset_test && number >= 100) begin
      f.headers_only = 1'b0;
      f.error_kind = ERR_NONE;
      f.cfg.alpha_r = 0;
      f.cfg.alpha_d = 0;
      f.cfg.min_range = 0;
      f.cfg.max_range = 255;
      f.cfg.det_cap = DET_CAP_W'(DET_CAP_MAX);
    end

    // Map and detections, then a cap taken from the count when asked
    if (number < case_paths.size()) begin
      if (!f.read_case(case_paths[number])) fail($sformatf("cannot read %s", case_paths[number]));
      f.headers_only = 1'b0;
    end else if (!f.headers_only) begin
      style = (style_choice < 0) ? $urandom_range(2, 0) : style_choice;
      if (limits_plan && f.frame_exp == -8'sd70) style = 1;
      if (reset_test && number >= 100) style = 0;
      f.fill_map(style, $urandom_range(60, 5));
    end
    if (!f.headers_only) f.run_model();
    // Cap of 1, exactly the count, or below it
    if (cap_plan == 1 && f.found() > 0) begin
      int limit;
      limit = (f.found() < DET_CAP_MAX) ? f.found() : DET_CAP_MAX;
      case (number % 4)
        0: f.cfg.det_cap = 1;
        1: f.cfg.det_cap = DET_CAP_W'(limit);
        2: f.cfg.det_cap = DET_CAP_W'($urandom_range(limit, 1));
        default:
        f.cfg.det_cap = DET_CAP_W'((f.found() > DET_CAP_MAX) ? DET_CAP_MAX : f.found() - 1);
      endcase
      if (f.cfg.det_cap == 0) f.cfg.det_cap = 1;
    end
    if (!f.headers_only && dumped < dump_limit) begin
      string path;
      path = $sformatf("%s/%s_frame%0d.txt", outdir, dump_name, number);
      f.dump(path);
      $fdisplay(dump_list_fd, "%s", path);
      dumped++;
    end

    // Context state of a frame is set once the last frame of that context is done
    while (sent.size() > 1 || (sent.size() == 1 && sent[0].ctx == f.ctx)) @(posedge clk);
    f.region = list_base + ADDR_W'(f.ctx) * LIST_CTX_STRIDE;
    ctx_cfg[f.ctx] = lh_ctx_cfg_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    ctx_cfg[f.ctx].flen = f.flen;
    ctx_cfg[f.ctx].range_start = f.range_start;
    ctx_cfg[f.ctx].cfar = f.cfg;
    ctx_cfg[f.ctx].seq = f.seq;
    ctx_cfg[f.ctx].stamp = f.stamp;
    ctx_flags[f.ctx] = lh_frame_flags_t'(f.ctx_flags);
    sent.push_back(f);
    pending.push_back(f);
  endtask

  // Contexts without a frame hold junk
  function automatic void scramble_idle_contexts();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      bit used = 1'b0;
      foreach (sent[index]) if (sent[index].ctx == CTX_W'(ctx)) used = 1'b1;
      if (!used) begin
        ctx_cfg[ctx]   = lh_ctx_cfg_t'({12{$urandom}});
        ctx_flags[ctx] = lh_frame_flags_t'($urandom);
      end
    end
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ca";
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = {"cfar_", test_name};
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    begin
      string path;
      if ($value$plusargs("case0=%s", path)) case_paths.push_back(path);
      if ($value$plusargs("case1=%s", path)) case_paths.push_back(path);
    end
    num_frames = 4;
    flen_choice = 0;
    mode_choice = -1;
    style_choice = -1;
    headers_only_pct = 0;
    error_pct = 0;
    cell_valid_pct = 80;
    frame_valid_pct = 70;
    feed = FEED_RANDOM;
    gate_force_pct = 0;
    test_en_pct = 0;
    cap_plan = 0;
    dump_limit = 0;
    limits_plan = 1'b0;
    reset_test = 1'b0;
    measure_tail = 1'b0;
    frames_done = 0;
    frames_taken = 0;
    cells_taken = 0;
    cell_stall_cycles = 0;
    first_cell_stalls = 0;
    gate_cycles = 0;
    busy_cycles = 0;
    tail_cycles = 0;
    dumped = 0;
    gate_force = 1'b0;
    test_en = 1'b0;
    ctx_cfg = '0;
    ctx_flags = '0;
    list_base = {8'($urandom_range(254, 1)), 12'($urandom), 20'h0} |
        (40'($urandom_range(255, 0)) << 12);
    u_mem.set_latency(4, 60);
    case (test_name)
      "ca": begin
        num_frames  = 6;
        mode_choice = 0;
        dump_limit  = 6;
      end
      "os": begin
        num_frames  = 6;
        mode_choice = 1;
        dump_limit  = 6;
      end
      "limits": begin
        num_frames  = 12;
        limits_plan = 1'b1;
        dump_limit  = 12;
      end
      "m256": begin
        num_frames  = 3;
        flen_choice = 1;
        dump_limit  = 1;
      end
      "m512": begin
        num_frames = 2;
        flen_choice = 2;
        feed = FEED_BACK_TO_BACK;
        dump_limit = 1;
        u_mem.set_latency(4, 20);
        u_mem.set_ready(100, 100, 100);
      end
      "full_rate": begin
        num_frames = 2;
        flen_choice = 2;
        feed = FEED_FULL_RATE;
        measure_tail = 1'b1;
      end
      "cap": begin
        num_frames = 9;
        cap_plan = 1;
        headers_only_pct = 15;
        dump_limit = 2;
      end
      "headers_only": begin
        num_frames = 8;
        flen_choice = 3;
        headers_only_pct = 70;
      end
      "slow_memory": begin
        num_frames = 3;
        cell_valid_pct = 100;
        u_mem.set_latency(100, 300);
        u_mem.set_ready(30, 30, 30);
        u_mem.set_valid(50, 50);
      end
      "errors": begin
        num_frames = 10;
        headers_only_pct = 20;
        error_pct = 80;
      end
      "reset": begin
        num_frames = 3;
        error_pct  = 20;
        reset_test = 1'b1;
        u_mem.set_latency(40, 120);
        u_mem.set_ready(60, 50, 60);
      end
      "gate": begin
        num_frames = 6;
        gate_force_pct = 50;
        test_en_pct = 30;
      end
      "directed": begin
        num_frames = 4;
        if (case_paths.size() != 2) $fatal(1, "the directed test needs +case0= and +case1=");
        dump_limit = 4;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("gate_force_pct=%d", gate_force_pct));
    void'($value$plusargs("test_en_pct=%d", test_en_pct));
    dump_list_fd = $fopen($sformatf("%s/%s.list", outdir, dump_name), "w");
    if (dump_list_fd == 0) $fatal(1, "cannot write the dump list in %s", outdir);
    scramble_idle_contexts();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset while the second frame writes its entries, then a clean frame
    // whose record is offered in the first cycle after reset
    if (reset_test) begin
      int burst_mark;
      queue_frame(100);
      queue_frame(101);
      while (!(frames_done == 1 && seen.size() > frame_first + 2) && frames_done < 2)
      @(posedge clk);
      if (frames_done == 2) fail("frame 101 finished before the reset point");
      burst_mark = seen.size() + $urandom_range(3, 0);
      while (seen.size() < burst_mark && sent.size() > 0) @(posedge clk);
      @(negedge clk);
      $display("%0d: reset after %0d list bursts of frame 101", cycles, seen.size() - frame_first);
      rst_n = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      sent.delete();
      pending.delete();
      u_mem.clear_error_ranges();
      frames_done = 0;
      queue_frame(0);
      @(negedge clk);
      rst_n = 1'b1;
      #1;
      if (frame_valid && frame_ready)
        $display("%0d: record taken in the first cycle after reset", cycles);
      else $display("%0d: record offered in the first cycle after reset, taken later", cycles);
      for (int number = 1; number < num_frames; number++) queue_frame(number);
    end else begin
      for (int number = 0; number < num_frames; number++) begin
        queue_frame(number);
        scramble_idle_contexts();
      end
    end

    while (frames_done < num_frames) @(posedge clk);
    repeat (20) @(posedge clk);
    $fclose(dump_list_fd);

    if (measure_tail) $display("MEASURE cfar_tail_cycles %0d", tail_cycles);
    if (busy) fail("busy after the last frame");
    if (gate_req) fail("clock requested after the last frame");
    if (outstanding) fail("bursts outstanding after the last frame");
    if (seen.size() != frame_first) fail("bursts after the last header");
    if (feed == FEED_FULL_RATE && cell_stall_cycles > 0)
      fail($sformatf(
           "cell ready low in %0d cycles at full rate (%0d at the first cell of a frame)",
           cell_stall_cycles,
           first_cell_stalls
           ));
    $display("%0d frames, %0d list bursts, %0d cells, %0d cycles with a cell waiting for ready",
             frames_done, seen.size(), cells_taken, cell_stall_cycles);
    $display("detector clock enabled in %0d of %0d cycles, busy in %0d", gate_cycles, cycles,
             busy_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_cfar: %0d errors", errors);
    $finish;
  end

  // Busy from the cycle after the record is taken until the header is done
  bit frame_in_unit = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_in_unit = 1'b0;
    end else begin
      if (frame_in_unit && !busy) fail("not busy while the unit holds a frame");
      if (hdr_done) frame_in_unit = 1'b0;
      if (frame_valid && frame_ready) frame_in_unit = 1'b1;
    end
  end

  // Handshakes and reset
  always @(posedge clk) begin
    if (rst_n && frame_valid && frame_ready && sent.size() > 0 && pending.size() > 0 &&
        sent[0] != pending[0])
      fail("record taken before the previous frame's header was acknowledged");
  end

  // Outputs are registered, so they are quiet from the second cycle of reset
  int reset_cycles = 0;
  always @(posedge clk) reset_cycles <= rst_n ? 0 : reset_cycles + 1;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_cycles > 0 |-> !frame_ready && !cell_ready &&
                   !wr_req_valid[WR_CLIENT_LIST] && !w_valid[WR_CLIENT_LIST] && !hdr_done &&
                   !overflow && !axi_err);

  a_pulses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {frame_ready, cell_ready, hdr_done, overflow, axi_err, gate_req, busy}
  ));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid[WR_CLIENT_LIST] && !wr_req_ready[WR_CLIENT_LIST] |=>
      wr_req_valid[WR_CLIENT_LIST] && $stable(
      wr_req[WR_CLIENT_LIST]
  ));

  // The list never exceeds its cap, and a header that counts more detections
  // than the cap carries OVERFLOW after exactly one overflow pulse
  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n) entry_beats_r <= cap_r);

  a_overflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_done |-> final_found_r <= final_cap_r ||
      (final_overflow_r && (overflow_pulses_r + int'(overflow)) == 1));

  always @(posedge clk) cap_r <= (sent.size() > 0) ? int'(sent[0].cfg.det_cap) : 0;

  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "tb_cfar: cycle watchdog");
  end

endmodule
