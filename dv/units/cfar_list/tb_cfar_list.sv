// Detection list writer through the master port into the memory model
module tb_cfar_list;
  import lh_pkg::*;

  typedef struct {
    logic [RANGE_W-1:0] row;
    logic [SYM_W-1:0] doppler;
    logic [CELL_W-1:0] power;
    logic [CFAR_SUM_W-1:0] range_sum;
    logic [CFAR_SUM_W-1:0] doppler_stat;
  } det_t;

  typedef struct {
    int number;
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    logic signed [EXP_W-1:0] frame_exp;
    logic headers_only;
    logic [SEQ_W-1:0] seq;
    logic [STAMP_W-1:0] stamp;
    logic [BIN_W-1:0] range_start;
    int det_cap;
    logic [31:0] ctx_flags;
    logic [ADDR_W-1:0] list_base;
    int error_kind;
    bit feedback;
    det_t dets[$];
  } frame_t;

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

  localparam logic [31:0] FLAG_VALID = 32'h1;
  localparam logic [31:0] FLAG_AXI_ERROR = 32'h4;
  localparam logic [31:0] FLAG_HEADERS_ONLY = 32'h8;
  localparam logic [31:0] FLAG_OVERFLOW = 32'h10;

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
  int headers_only_pct;
  int error_pct;
  int det_valid_pct;
  int done_delay_max;
  int count_max;
  int cap_mode;
  int exp_mode;
  int feedback_pct;
  int min_count;

  // Design
  logic frame_valid;
  logic frame_ready;
  lh_be_frame_t frame;
  logic det_valid;
  logic det_ready;
  lh_det_t det;
  logic det_done;
  logic [ADDR_W-1:0] list_base;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lh_frame_flags_t [NUM_CTX-1:0] ctx_flags;
  logic hdr_done;
  logic [CTX_W-1:0] hdr_done_ctx;
  logic overflow;
  logic [CTX_W-1:0] overflow_ctx;
  logic axi_err;
  logic [CTX_W-1:0] axi_err_ctx;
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

  lh_cfar_list u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_frame_valid (frame_valid),
      .o_frame_ready (frame_ready),
      .i_frame       (frame),
      .i_det_valid   (det_valid),
      .o_det_ready   (det_ready),
      .i_det         (det),
      .i_det_done    (det_done),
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
      .o_busy        (busy)
  );

  // The tile writer adds background bursts, the map export stays quiet
  localparam logic [ADDR_W-1:0] BACKGROUND_REGION = 40'h30_0000_0000;
  int background_pct;
  int background_sent;
  int background_done;
  int background_beats;
  logic [ADDR_W-1:0] background_addr;
  int frames_done;
  int entries_checked;
  int failed_bursts;
  int overflow_frames;
  int low_exp_frames;

  assign wr_req_valid[WR_CLIENT_MAP] = 1'b0;
  assign wr_req[WR_CLIENT_MAP] = '0;
  assign w_valid[WR_CLIENT_MAP] = 1'b0;
  assign w_data[WR_CLIENT_MAP] = '0;
  assign w_last[WR_CLIENT_MAP] = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_valid[WR_CLIENT_TILE] <= 1'b0;
      wr_req[WR_CLIENT_TILE] <= '0;
      w_valid[WR_CLIENT_TILE] <= 1'b0;
      w_data[WR_CLIENT_TILE] <= '0;
      w_last[WR_CLIENT_TILE] <= 1'b0;
      background_beats = 0;
      background_sent  = 0;
      background_done  = 0;
      background_addr  = BACKGROUND_REGION;
    end else begin
      if (b_valid[WR_CLIENT_TILE]) background_done++;
      if (wr_req_valid[WR_CLIENT_TILE] && wr_req_ready[WR_CLIENT_TILE]) begin
        wr_req_valid[WR_CLIENT_TILE] <= 1'b0;
        background_beats += int'(wr_req[WR_CLIENT_TILE].len) + 1;
        background_sent++;
      end
      if (w_valid[WR_CLIENT_TILE] && w_ready[WR_CLIENT_TILE]) background_beats--;
      w_valid[WR_CLIENT_TILE] <= (background_beats > 0);
      w_data[WR_CLIENT_TILE]  <= {$urandom, $urandom, $urandom, $urandom};
      w_last[WR_CLIENT_TILE]  <= (background_beats == 1);
      if (!wr_req_valid[WR_CLIENT_TILE] && background_beats == 0 && frames_done < num_frames &&
          $urandom_range(
              999, 0
          ) < background_pct) begin
        wr_req_valid[WR_CLIENT_TILE] <= 1'b1;
        wr_req[WR_CLIENT_TILE] <= '{addr: background_addr, len: 8'd15};
        background_addr += 256;
      end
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

  // Layout from the specification
  function automatic int m_of(lh_flen_e flen);
    return (flen == FLEN_128) ? 128 : (flen == FLEN_256) ? 256 : 512;
  endfunction

  function automatic logic [ADDR_W-1:0] hdr_addr(frame_t f);
    return f.list_base + ADDR_W'(f.ctx) * 40'h8000;
  endfunction

  function automatic logic [ADDR_W-1:0] entry_addr(frame_t f, int index);
    return hdr_addr(f) + 40'd64 + ADDR_W'(16 * index);
  endfunction

  function automatic int written_of(frame_t f);
    return (f.dets.size() < f.det_cap) ? f.dets.size() : f.det_cap;
  endfunction

  // Round value x 2^scale to binary32 with exact integer arithmetic: the
  // result is value / 2^shift rounded to an integer, ties to even, where the
  // shift keeps 24 significant bits, or counts units of 2^-149 below the
  // normal range
  function automatic logic [31:0] to_binary32(logic [CFAR_SUM_W-1:0] value, int scale);
    int msb;
    int exponent;
    int shift;
    logic [127:0] wide;
    logic [127:0] kept;
    logic [127:0] rest;
    logic [127:0] half;
    if (value == '0) return 32'h0;
    msb = 0;
    for (int b = 0; b < CFAR_SUM_W; b++) if (value[b]) msb = b;
    exponent = msb + scale;
    shift = (exponent >= -126) ? msb - 23 : -149 - scale;
    wide = 128'(value);
    if (shift <= 0) begin
      kept = wide << -shift;
    end else if (shift >= 127) begin
      kept = '0;
    end else begin
      kept = wide >> shift;
      rest = wide - (kept << shift);
      half = 128'(1) << (shift - 1);
      if (rest > half || (rest == half && kept[0])) kept = kept + 1'b1;
    end
    if (exponent < -126) return 32'(kept);
    if (kept == (128'(1) << 24)) begin
      kept = 128'(1) << 23;
      exponent++;
    end
    if (exponent > 127) return 32'h7F80_0000;
    return {1'b0, 8'(exponent + 127), kept[22:0]};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] entry_beat(frame_t f, int index);
    det_t d;
    int   scale;
    d = f.dets[index];
    scale = 2 * int'(f.frame_exp) - 4;
    return {
      to_binary32(d.doppler_stat, scale),
      to_binary32(d.range_sum, scale),
      d.power,
      7'h0,
      d.doppler,
      8'h0,
      d.row
    };
  endfunction

  function automatic logic [31:0] header_word(frame_t f, int word, bit final_header, bit axi_error);
    case (word)
      0: return 32'h5444_484C;
      1: return f.seq;
      2: return final_header ? 32'(written_of(f)) : 32'h0;
      3: begin
        if (!final_header) return 32'h0;
        return f.ctx_flags | FLAG_VALID | (axi_error ? FLAG_AXI_ERROR : 32'h0) |
            (f.headers_only ? FLAG_HEADERS_ONLY : 32'h0) |
            (f.dets.size() > f.det_cap ? FLAG_OVERFLOW : 32'h0);
      end
      4: return 32'(f.det_cap);
      5: return 32'(m_of(f.flen));
      6: return 32'(f.range_start);
      7: return 32'(f.ctx);
      8: return final_header ? 32'(f.dets.size()) : 32'h0;
      12: return f.stamp[31:0];
      13: return f.stamp[63:32];
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] lane(logic [AXI_DATA_W-1:0] beat, int index);
    return beat[32*index+:32];
  endfunction

  // Errors of a frame are armed when its record is taken, after the previous
  // frame has been checked and its error windows removed. An entry error sits
  // on the first entry or one just past a 4 KB boundary, which always starts a
  // burst, however the entries are grouped.
  function automatic void inject_error(frame_t f);
    case (f.error_kind)
      ERR_ENTRY: begin
        int choices[$];
        int index;
        for (int k = 0; k < written_of(f); k++)
        if (k == 0 || (k + 4) % 256 == 0) choices.push_back(k);
        index = choices[$urandom_range(choices.size()-1, 0)];
        u_mem.add_error_range(entry_addr(f, index), entry_addr(f, index) + 16, AXI_RESP_SLVERR,
                              1'b1, 1'b0);
      end
      ERR_OPEN: u_mem.add_error_range(hdr_addr(f), hdr_addr(f) + 16, AXI_RESP_DECERR, 1'b1, 1'b0);
      default:  ;
    endcase
  endfunction

  // Frame source: a record, then the detections and the done pulse
  frame_t sent[$];
  frame_t pending_records[$];
  frame_t current;
  int det_pos;
  int det_total;
  int done_wait;
  bit in_frame;

  function automatic lh_be_frame_t record_of(frame_t f);
    return '{ctx: f.ctx, flen: f.flen, frame_exp: f.frame_exp, headers_only: f.headers_only};
  endfunction

  function automatic lh_det_t det_of(det_t d);
    return
    '{
        row: d.row,
        doppler: d.doppler,
        power: d.power,
        range_sum: d.range_sum,
        doppler_stat: d.doppler_stat
    }
    ;
  endfunction

  // A record queued during reset is offered in the first cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      det_valid <= 1'b0;
      det_done  <= 1'b0;
      in_frame = 1'b0;
      frame_valid <= (pending_records.size() > 0);
      if (pending_records.size() > 0) frame <= record_of(pending_records[0]);
    end else begin
      det_done <= 1'b0;
      if (frame_valid && frame_ready) begin
        current = pending_records.pop_front();
        inject_error(current);
        det_pos   = 0;
        det_total = current.dets.size();
        done_wait = $urandom_range(done_delay_max, 0);
        in_frame  = !current.headers_only;
      end
      if (det_valid && det_ready) det_pos++;

      frame_valid <= 1'b0;
      if (pending_records.size() > 0 && !in_frame && !(frame_valid && frame_ready)) begin
        frame_valid <= 1'b1;
        frame <= record_of(pending_records[0]);
      end

      // Detections hold until taken
      if (!(det_valid && !det_ready)) begin
        det_valid <= 1'b0;
        if (in_frame && det_pos < det_total && $urandom_range(99, 0) < det_valid_pct) begin
          det_valid <= 1'b1;
          det <= det_of(current.dets[det_pos]);
        end
      end

      if (in_frame && det_pos == det_total && !(det_valid && !det_ready)) begin
        if (done_wait == 0) begin
          det_done <= 1'b1;
          in_frame = 1'b0;
        end else begin
          done_wait--;
        end
      end
    end
  end

  // Client-side monitor: every burst the list writer issued, with its beats and response
  seen_burst_t seen[$];
  int w_index;
  int b_index;
  int frame_first;
  int err_pulses;
  int overflow_pulses;
  bit w_in_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen.delete();
      w_index = 0;
      b_index = 0;
      frame_first = 0;
      err_pulses = 0;
      overflow_pulses = 0;
      w_in_burst = 1'b0;
      if (wr_req_valid[WR_CLIENT_LIST] || w_valid[WR_CLIENT_LIST] || hdr_done || overflow ||
          axi_err || frame_ready)
        fail("valid or ready output high in reset");
    end else begin
      cycles++;
      if (wr_req_valid[WR_CLIENT_LIST] && wr_req_ready[WR_CLIENT_LIST]) begin
        seen_burst_t burst;
        burst.addr = wr_req[WR_CLIENT_LIST].addr;
        burst.len = wr_req[WR_CLIENT_LIST].len;
        burst.grant_cycle = cycles;
        burst.b_cycle = -1;
        seen.push_back(burst);
      end

      // Beats of a burst must follow each other with no gap
      if (w_in_burst && !w_valid[WR_CLIENT_LIST]) fail("gap in the W beats of a list burst");
      if (w_valid[WR_CLIENT_LIST] && w_ready[WR_CLIENT_LIST]) begin
        if (w_index >= seen.size()) begin
          fail("W beat before its grant");
        end else begin
          seen[w_index].data.push_back(w_data[WR_CLIENT_LIST]);
          w_in_burst = !w_last[WR_CLIENT_LIST];
          if (w_last[WR_CLIENT_LIST]) begin
            if (seen[w_index].data.size() != int'(seen[w_index].len) + 1)
              fail($sformatf(
                   "burst at %h: %0d beats for len %0d",
                   seen[w_index].addr,
                   seen[w_index].data.size(),
                   seen[w_index].len
                   ));
            w_index++;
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
        if (sent.size() > 0 && axi_err_ctx != sent[0].ctx)
          fail($sformatf(
               "error pulse for context %0d in a frame of context %0d", axi_err_ctx, sent[0].ctx));
        if (sent.size() > 0 && sent[0].feedback) ctx_flags[axi_err_ctx].axi_error = 1'b1;
      end
      if (overflow) begin
        overflow_pulses++;
        if (sent.size() > 0 && overflow_ctx != sent[0].ctx)
          fail($sformatf(
               "overflow pulse for context %0d in a frame of context %0d", overflow_ctx, sent[0].ctx
               ));
        if (sent.size() > 0 && sent[0].feedback) ctx_flags[overflow_ctx].overflow = 1'b1;
      end
      if (hdr_done) check_frame();
    end
  end

  // Everything one frame wrote, checked when its final header is acknowledged
  function automatic void check_frame();
    frame_t f;
    int written;
    int count;
    int last;
    int next_entry;
    int frame_errors;
    bit axi_error;
    longint entries_last_b;
    if (sent.size() == 0) begin
      fail("header done with no frame outstanding");
      return;
    end
    f = sent.pop_front();
    written = written_of(f);
    count = seen.size() - frame_first;
    last = seen.size() - 1;
    if (hdr_done_ctx != f.ctx)
      fail($sformatf("frame %0d: header done for context %0d", f.number, hdr_done_ctx));
    if (count < 2) begin
      fail($sformatf("frame %0d: %0d bursts", f.number, count));
      frame_first = seen.size();
      return;
    end
    if (b_index != seen.size()) fail($sformatf("frame %0d: done before every B", f.number));

    // Opening header first, and nothing else until its response
    if (seen[frame_first].addr != hdr_addr(f) || seen[frame_first].len != 3)
      fail($sformatf(
           "frame %0d: first burst at %h len %0d, expected the header at %h",
           f.number,
           seen[frame_first].addr,
           seen[frame_first].len,
           hdr_addr(
               f
           )
           ));
    if (seen[frame_first+1].grant_cycle <= seen[frame_first].b_cycle)
      fail($sformatf("frame %0d: burst granted before the opening header's response", f.number));

    // Entries in order at their documented addresses, in bursts of 1 to 16 inside 4 KB pages
    frame_errors = 0;
    next_entry = 0;
    entries_last_b = seen[frame_first].b_cycle;
    axi_error = seen[frame_first].resp[1];
    for (int index = frame_first + 1; index < last; index++) begin
      seen_burst_t burst;
      burst = seen[index];
      if (burst.addr != entry_addr(
              f, next_entry
          ) || burst.len > 15 || next_entry + int'(burst.len) + 1 > written ||
              burst.addr[39:12] != (burst.addr + 40'(16 * int'(burst.len))) >> 12) begin
        fail($sformatf(
             "frame %0d: burst at %h len %0d, expected entry %0d at %h of %0d",
             f.number,
             burst.addr,
             burst.len,
             next_entry,
             entry_addr(
                 f, next_entry
             ),
             written
             ));
        break;
      end
      if (burst.b_cycle > entries_last_b) entries_last_b = burst.b_cycle;
      if (burst.resp[1]) axi_error = 1'b1;
      for (int beat = 0; beat <= int'(burst.len); beat++) begin
        logic [AXI_DATA_W-1:0] expected;
        expected = entry_beat(f, next_entry);
        if (burst.data[beat] != expected && frame_errors < 8) begin
          fail($sformatf(
               "frame %0d entry %0d: sent %h, expected %h",
               f.number,
               next_entry,
               burst.data[beat],
               expected
               ));
          frame_errors++;
        end
        if (!burst.resp[1] && u_mem.peek(
                64'(entry_addr(f, next_entry))
            ) != expected && frame_errors < 8) begin
          fail($sformatf(
               "frame %0d entry %0d: memory holds %h",
               f.number,
               next_entry,
               u_mem.peek(
                   64'(entry_addr(f, next_entry))
               )
               ));
          frame_errors++;
        end
        next_entry++;
        entries_checked++;
      end
    end
    if (next_entry != written)
      fail($sformatf("frame %0d: %0d entries written, expected %0d", f.number, next_entry, written
           ));

    // Final header after every entry response, and only then done
    if (seen[last].addr != hdr_addr(f) || seen[last].len != 3)
      fail($sformatf(
           "frame %0d: last burst at %h, expected the header at %h",
           f.number,
           seen[last].addr,
           hdr_addr(
               f
           )
           ));
    if (seen[last].grant_cycle <= entries_last_b)
      fail($sformatf("frame %0d: final header granted before the last entry response", f.number));
    if (seen[last].b_cycle >= cycles)
      fail($sformatf("frame %0d: done before the final header response", f.number));

    // Header words as sent, and as stored
    for (int word = 0; word < 16; word++) begin
      logic [31:0] open_word;
      logic [31:0] final_word;
      open_word  = lane(seen[frame_first].data[word/4], word % 4);
      final_word = lane(seen[last].data[word/4], word % 4);
      if (open_word != header_word(f, word, 1'b0, 1'b0))
        fail($sformatf(
             "frame %0d opening header word %0d: %h, expected %h",
             f.number,
             word,
             open_word,
             header_word(
                 f, word, 1'b0, 1'b0
             )
             ));
      if (final_word != header_word(f, word, 1'b1, axi_error))
        fail($sformatf(
             "frame %0d final header word %0d: %h, expected %h",
             f.number,
             word,
             final_word,
             header_word(
                 f, word, 1'b1, axi_error
             )
             ));
      if (!seen[last].resp[1] && lane(
              u_mem.peek(64'(hdr_addr(f) + ADDR_W'(16 * (word / 4)))), word % 4
          ) != header_word(
              f, word, 1'b1, axi_error
          ))
        fail($sformatf("frame %0d: stored header word %0d differs", f.number, word));
    end

    // One error pulse per failed burst, one overflow pulse per frame past its cap
    begin
      int failed;
      failed = 0;
      for (int index = frame_first; index <= last; index++) if (seen[index].resp[1]) failed++;
      if (err_pulses != failed)
        fail($sformatf(
             "frame %0d: %0d error pulses for %0d failed bursts", f.number, err_pulses, failed));
      failed_bursts += failed;
      if (f.dets.size() > f.det_cap) overflow_frames++;
      if (f.frame_exp < -104 && written > 0) low_exp_frames++;
      if (f.error_kind != ERR_NONE && failed == 0)
        fail($sformatf("frame %0d: injected error not seen", f.number));
      if (overflow_pulses != (f.dets.size() > f.det_cap ? 1 : 0))
        fail($sformatf(
             "frame %0d: %0d overflow pulses for %0d detections and cap %0d",
             f.number,
             overflow_pulses,
             f.dets.size(),
             f.det_cap
             ));
    end
    err_pulses = 0;
    overflow_pulses = 0;
    frame_first = seen.size();
    u_mem.clear_error_ranges();
    frames_done++;
  endfunction

  // Sums of assorted sizes, with exact ties for the rounding
  function automatic logic [CFAR_SUM_W-1:0] random_sum();
    logic [CFAR_SUM_W-1:0] value;
    int width;
    value = {$urandom, $urandom, $urandom};
    case ($urandom_range(
        5, 0
    ))
      0: return '0;
      1: begin
        width = $urandom_range(CFAR_SUM_W, 1);
        value = value & ('1 >> (CFAR_SUM_W - width));
        value[width-1] = 1'b1;
        return value;
      end
      2: begin
        // 25 significant bits ending in 1: a tie once rounded to 24
        width = $urandom_range(CFAR_SUM_W - 25, 0);
        return CFAR_SUM_W'({1'b1, 23'($urandom), 1'b1}) << width;
      end
      3: return CFAR_SUM_W'($urandom_range(255, 1));
      4: return '1 >> $urandom_range(3, 0);
      default: return value;
    endcase
  endfunction

  function automatic logic signed [EXP_W-1:0] random_exp();
    int choices[15] = '{-128, -127, -110, -105, -104, -103, -75, -74, -73, 0, 40, 63, 64, 65, 127};
    case (exp_mode)
      0: return EXP_W'($urandom_range(60, 0) - 20);
      1: return EXP_W'(choices[$urandom_range(14, 0)] + $urandom_range(2, 0) - 1);
      default: return EXP_W'($urandom_range(255, 0));
    endcase
  endfunction

  // Detection count and cap, from the test's mode
  function automatic void pick_count_cap(int number, output int count, output int cap);
    int counts[11] = '{0, 1, 5, 40, 41, 39, 1100, 1024, 300, 17, 12};
    int caps  [11] = '{1, 1, 1, 40, 40, 40, 1024, 1024, 253, 16, 1024};
    case (cap_mode)
      1: begin
        count = counts[number%11];
        cap   = caps[number%11];
      end
      default: begin
        count = $urandom_range(count_max, 0);
        cap   = ($urandom_range(3, 0) == 0) ? $urandom_range(count_max, 1) : DET_CAP_MAX;
      end
    endcase
  endfunction

  // Build a frame and its context state, then queue its record
  task automatic queue_frame(int number);
    frame_t f;
    int count;
    int position;
    int m;
    f.number = number;
    f.ctx = CTX_W'(number % NUM_CTX);
    f.flen = lh_flen_e'($urandom_range(2, 0));
    f.frame_exp = random_exp();
    f.headers_only = ($urandom_range(99, 0) < headers_only_pct);
    f.seq = $urandom;
    f.stamp = {$urandom, $urandom};
    f.range_start = BIN_W'($urandom_range(RANGE_START_MAX, 0));
    f.ctx_flags = {27'h0, 2'b00, $urandom_range(1, 0) == 1, $urandom_range(1, 0) == 1, 1'b0} |
        (f.headers_only ? FLAG_HEADERS_ONLY : 32'h0);
    f.list_base = list_base;
    f.feedback = ($urandom_range(99, 0) < feedback_pct);
    pick_count_cap(number, count, f.det_cap);
    if (count < min_count) count = min_count;
    if (f.headers_only) count = 0;

    // Detections in raster order
    m = m_of(f.flen);
    position = $urandom_range(20, 0);
    for (int index = 0; index < count; index++) begin
      det_t d;
      if (position >= 256 * m) break;
      d.row = RANGE_W'(position / m);
      d.doppler = SYM_W'(position % m);
      d.power = $urandom;
      d.range_sum = random_sum();
      d.doppler_stat = random_sum();
      f.dets.push_back(d);
      position += $urandom_range(256 * m / (count + 1), 2);
    end

    f.error_kind = ERR_NONE;
    if ($urandom_range(99, 0) < error_pct) begin
      f.error_kind = (written_of(f) == 0) ? $urandom_range(ERR_CLOSE, ERR_OPEN) :
          $urandom_range(ERR_CLOSE, ERR_ENTRY);
    end

    // Context state is set while an earlier frame may still be running in another context
    while (sent.size() > 1) @(posedge clk);
    ctx_cfg[f.ctx].seq = f.seq;
    ctx_cfg[f.ctx].stamp = f.stamp;
    ctx_cfg[f.ctx].range_start = f.range_start;
    ctx_cfg[f.ctx].cfar.det_cap = DET_CAP_W'(f.det_cap);
    ctx_flags[f.ctx] = lh_frame_flags_t'(f.ctx_flags);
    sent.push_back(f);
    pending_records.push_back(f);
  endtask

  // The final-header error is armed once the opening header has its response
  int close_error_frame = -1;

  always @(posedge clk) begin
    if (rst_n && sent.size() > 0 && sent[0].error_kind == ERR_CLOSE &&
        sent[0].number != close_error_frame && seen.size() > frame_first &&
        seen[frame_first].b_cycle > 0) begin
      u_mem.add_error_range(hdr_addr(sent[0]), hdr_addr(sent[0]) + 16, AXI_RESP_SLVERR, 1'b1, 1'b0);
      close_error_frame = sent[0].number;
    end
  end

  // A record is taken only when the previous frame is finished
  always @(posedge clk) begin
    if (rst_n && frame_valid && frame_ready && busy) fail("record taken while busy");
  end

  initial begin
    bit reset_test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    num_frames = 6;
    reset_test = 1'b0;
    headers_only_pct = 15;
    error_pct = 0;
    det_valid_pct = 80;
    done_delay_max = 30;
    count_max = 60;
    cap_mode = 0;
    exp_mode = 0;
    feedback_pct = 0;
    min_count = 0;
    frames_done = 0;
    background_pct = 0;
    ctx_cfg = '0;
    ctx_flags = '0;
    list_base = {8'($urandom_range(254, 1)), 20'($urandom), 12'h0};
    u_mem.set_latency(4, 60);
    case (test_name)
      "basic": begin
        feedback_pct = 50;
      end
      "caps": begin
        num_frames = 11;
        cap_mode = 1;
        headers_only_pct = 0;
        det_valid_pct = 100;
        done_delay_max = 2;
        u_mem.set_ready(100, 100, 100);
      end
      "float": begin
        num_frames = 8;
        count_max = 300;
        exp_mode = 1;
        headers_only_pct = 0;
      end
      "errors": begin
        num_frames = 12;
        count_max = 600;
        error_pct = 80;
        background_pct = 30;
        feedback_pct = 50;
        exp_mode = 2;
      end
      "backpressure": begin
        num_frames = 5;
        count_max = 200;
        det_valid_pct = 100;
        background_pct = 50;
        exp_mode = 2;
        u_mem.set_latency(50, 300);
        u_mem.set_ready(30, 20, 30);
        u_mem.set_valid(40, 40);
      end
      "headers_only": begin
        num_frames = 10;
        headers_only_pct = 70;
        done_delay_max = 0;
      end
      "reset": begin
        num_frames = 4;
        count_max = 400;
        error_pct = 30;
        reset_test = 1'b1;
        headers_only_pct = 0;
        u_mem.set_latency(20, 120);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset while the second frame's entries are in flight, then start over
    if (reset_test) begin
      min_count = 100;
      queue_frame(100);
      queue_frame(101);
      min_count = 0;
      while (!(frames_done == 1 && seen.size() > frame_first + 1)) @(posedge clk);
      repeat ($urandom_range(6, 0)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      sent.delete();
      pending_records.delete();
      u_mem.clear_error_ranges();
      frames_done = 0;
      queue_frame(0);
      @(negedge clk);
      rst_n = 1'b1;
      #1;
      if (!frame_valid || !frame_ready) fail("record not taken in the first cycle after reset");
      for (int number = 1; number < num_frames; number++) queue_frame(number);
    end else begin
      for (int number = 0; number < num_frames; number++) queue_frame(number);
    end

    while (frames_done < num_frames) @(posedge clk);
    for (
        int wait_cycles = 0; wait_cycles < 5000 && background_done != background_sent; wait_cycles++
    )
    @(posedge clk);
    repeat (50) @(posedge clk);

    if (busy) fail("busy after the last frame");
    if (background_done != background_sent) fail("background bursts left unanswered");
    if (outstanding) fail("bursts outstanding after the last frame");
    if (seen.size() != frame_first) fail("bursts after the last header");
    $display("%0d frames, %0d list bursts, %0d background bursts", frames_done, seen.size(),
             background_sent);
    $display("%0d entries checked, %0d failed bursts, %0d frames past the cap, %0d with E < -104",
             entries_checked, failed_bursts, overflow_frames, low_exp_frames);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_cfar_list: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (1500000) @(posedge clk);
    $fatal(1, "tb_cfar_list: cycle watchdog");
  end

endmodule
