// Map export and channel map through the master port into the memory model
module tb_mapx;
  import lh_pkg::*;

  typedef struct {
    int number;
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    logic signed [EXP_W-1:0] frame_exp;
    logic headers_only;
    logic [SEQ_W-1:0] seq;
    logic [BIN_W-1:0] range_start;
    logic [31:0] ctx_flags;
    logic [15:0] dropped;
    logic [ADDR_W-1:0] map_base;
    logic [ADDR_W-1:0] chan_base;
    logic [STAMP_W-1:0] stamp;
    bit chan_en;
    int error_kind;
    logic [CELL_W-1:0] cells[];
    lh_chan_value_t chan_values[];
    logic [CELL_W-1:0] chan_cells[];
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
  localparam int ERR_ROW = 1;
  localparam int ERR_OPEN = 2;
  localparam int ERR_CLOSE = 3;
  localparam int ERR_CHAN_ROW = 4;
  localparam int ERR_CHAN_OPEN = 5;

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
  bit reset_test;
  int flen_choice;
  int headers_only_pct;
  int error_pct;
  int cell_valid_pct;
  int random_err_pct;
  int chan_pct;
  int chan_valid_pct;
  bit chan_chosen;
  int frame_exp_choice;

  // Design
  logic frame_valid;
  logic frame_ready;
  lh_be_frame_t frame;
  logic cell_valid;
  logic cell_ready;
  logic [CELL_W-1:0] cell_data;
  lh_cell_tag_t cell_tag;
  logic [ADDR_W-1:0] map_base;
  logic [ADDR_W-1:0] chan_base;
  logic chan_valid;
  logic chan_ready;
  lh_chan_value_t chan_data;
  lh_chan_tag_t chan_tag;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lh_frame_flags_t [NUM_CTX-1:0] ctx_flags;
  logic [NUM_CTX-1:0][15:0] ctx_dropped;
  logic hdr_done;
  logic [CTX_W-1:0] hdr_done_ctx;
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

  lh_mapx u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_frame_valid (frame_valid),
      .o_frame_ready (frame_ready),
      .i_frame       (frame),
      .i_cell_valid  (cell_valid),
      .o_cell_ready  (cell_ready),
      .i_cell_data   (cell_data),
      .i_cell_tag    (cell_tag),
      .i_chan_valid  (chan_valid),
      .o_chan_ready  (chan_ready),
      .i_chan_data   (chan_data),
      .i_chan_tag    (chan_tag),
      .i_map_base    (map_base),
      .i_chan_base   (chan_base),
      .i_ctx_cfg     (ctx_cfg),
      .i_ctx_flags   (ctx_flags),
      .i_ctx_dropped (ctx_dropped),
      .o_wr_req_valid(wr_req_valid[WR_CLIENT_MAP]),
      .i_wr_req_ready(wr_req_ready[WR_CLIENT_MAP]),
      .o_wr_req      (wr_req[WR_CLIENT_MAP]),
      .o_w_valid     (w_valid[WR_CLIENT_MAP]),
      .i_w_ready     (w_ready[WR_CLIENT_MAP]),
      .o_w_data      (w_data[WR_CLIENT_MAP]),
      .o_w_last      (w_last[WR_CLIENT_MAP]),
      .i_b_valid     (b_valid[WR_CLIENT_MAP]),
      .i_b_resp      (b_resp[WR_CLIENT_MAP]),
      .o_hdr_done    (hdr_done),
      .o_hdr_done_ctx(hdr_done_ctx),
      .o_axi_err     (axi_err),
      .o_axi_err_ctx (axi_err_ctx),
      .o_busy        (busy)
  );

  // The other clients stay quiet
  // The tile writer adds background bursts, the list writer stays quiet
  localparam logic [ADDR_W-1:0] BACKGROUND_REGION = 40'h20_0000_0000;
  int background_pct;
  int background_sent;
  int background_done;
  int background_beats;
  logic [ADDR_W-1:0] background_addr;

  assign wr_req_valid[WR_CLIENT_LIST] = 1'b0;
  assign wr_req[WR_CLIENT_LIST] = '0;
  assign w_valid[WR_CLIENT_LIST] = 1'b0;
  assign w_data[WR_CLIENT_LIST] = '0;
  assign w_last[WR_CLIENT_LIST] = 1'b0;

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

  function automatic logic [ADDR_W-1:0] row_addr(frame_t f, int row);
    return f.map_base + ADDR_W'(f.ctx) * 40'h8_0000 + ADDR_W'(row * m_of(f.flen) * 4);
  endfunction

  function automatic logic [ADDR_W-1:0] hdr_addr(frame_t f);
    return f.map_base + 40'h18_0000 + ADDR_W'(f.ctx) * 64;
  endfunction

  // Channel map row of channel c and kept bin n
  function automatic logic [ADDR_W-1:0] chan_row_addr(frame_t f, int c, int n);
    return f.chan_base + ADDR_W'(f.ctx) * 40'h20_0000 + ADDR_W'((c * 256 + n) * m_of(f.flen) * 4);
  endfunction

  function automatic logic [ADDR_W-1:0] chan_hdr_addr(frame_t f);
    return f.chan_base + 40'h60_0000 + ADDR_W'(f.ctx) * 64;
  endfunction

  function automatic bit in_chan_region(frame_t f, logic [ADDR_W-1:0] addr);
    return addr >= f.chan_base && addr < f.chan_base + 40'h60_0000 + 192;
  endfunction

  // The cell of the specification: the smallest E of at least -128 for which
  // both parts, rounded to nearest with ties to even at 2^E, fit 12 bits. A
  // nonzero part is at least 2^f, so no E below f - 12 can fit.
  function automatic longint round_even_scaled(longint value, int shift);
    longint whole;
    longint rest;
    if (shift <= 0) return value <<< (-shift);
    whole = value >>> shift;
    rest  = value - (whole <<< shift);
    if (2 * rest > (longint'(1) << shift)) return whole + 1;
    if (2 * rest == (longint'(1) << shift) && whole[0]) return whole + 1;
    return whole;
  endfunction

  function automatic logic [CELL_W-1:0] expected_cell(lh_chan_value_t value, int frame_exp);
    int f;
    int start;
    longint re;
    longint im;
    f = frame_exp - 2;
    if (value.i == 0 && value.q == 0) return 32'h8000_0000;
    start = (f - 12 > -128) ? f - 12 : -128;
    for (int e = start; e <= 127; e++) begin
      if (e - f < -40) continue;
      re = round_even_scaled(longint'(value.i), e - f);
      im = round_even_scaled(longint'(value.q), e - f);
      if (re >= -2048 && re <= 2047 && im >= -2048 && im <= 2047)
        return {8'(e), 12'(im), 12'(re)};
    end
    $fatal(1, "no exponent fits %0d %0d at frame exponent %0d", value.i, value.q, frame_exp);
    return '0;
  endfunction

  function automatic logic [31:0] header_word(frame_t f, int word, bit final_header, bit axi_error,
                                              bit chan = 1'b0);
    case (word)
      0: return chan ? 32'h4D43_484C : 32'h5052_484C;
      1: return f.seq;
      2: return m_of(f.flen);
      3: return 32'(f.frame_exp);
      4:
      if (!final_header) return 32'h0;
      else
        return f.ctx_flags | 32'h1 | (axi_error ? 32'h4 : 32'h0) | (f.headers_only ? 32'h8 : 32'h0);
      5: return 32'(f.dropped);
      6: return 32'(f.range_start);
      7: return 32'(f.ctx);
      12: return f.stamp[31:0];
      13: return f.stamp[63:32];
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] lane(logic [AXI_DATA_W-1:0] beat, int index);
    return beat[32*index+:32];
  endfunction

  // Frame source: a record, then the cells of every row in order
  frame_t sent[$];
  frame_t pending_records[$];
  frame_t current;
  int cell_pos;
  int cell_total;
  int chan_pos;
  int chan_total;
  int frames_done;
  longint first_cell_cycle;
  longint last_cell_cycle;
  longint cells_taken;

  function automatic lh_be_frame_t record_of(frame_t f);
    return '{ctx: f.ctx, flen: f.flen, frame_exp: f.frame_exp, headers_only: f.headers_only};
  endfunction

  // Errors of a frame are armed when its record is taken, after the previous
  // frame has been checked and its error windows removed
  function automatic void inject_error(frame_t f);
    case (f.error_kind)
      ERR_ROW: begin
        int row;
        row = $urandom_range(255, 0);
        u_mem.add_error_range(row_addr(f, row), row_addr(f, row) + 16, AXI_RESP_SLVERR, 1'b1, 1'b0);
      end
      ERR_OPEN: u_mem.add_error_range(hdr_addr(f), hdr_addr(f) + 64, AXI_RESP_DECERR, 1'b1, 1'b0);
      ERR_CHAN_ROW: begin
        logic [ADDR_W-1:0] addr;
        addr = chan_row_addr(f, $urandom_range(3, 0), $urandom_range(255, 0));
        u_mem.add_error_range(addr, addr + 16, AXI_RESP_SLVERR, 1'b1, 1'b0);
      end
      ERR_CHAN_OPEN:
      u_mem.add_error_range(chan_hdr_addr(f), chan_hdr_addr(f) + 64, AXI_RESP_SLVERR, 1'b1, 1'b0);
      default:  ;
    endcase
  endfunction

  // A record queued during reset is offered in the first cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      cell_total = 0;
      cell_pos   = 0;
      chan_total = 0;
      chan_pos   = 0;
      frame_valid <= (pending_records.size() > 0);
      if (pending_records.size() > 0) frame <= record_of(pending_records[0]);
    end else begin
      if (frame_valid && frame_ready) begin
        current = pending_records.pop_front();
        inject_error(current);
        cell_pos   = 0;
        cell_total = current.headers_only ? 0 : 256 * m_of(current.flen);
        chan_pos   = 0;
        chan_total = (current.headers_only || !current.chan_en) ? 0 : 1024 * m_of(current.flen);
      end
      if (cell_valid && cell_ready) begin
        cell_pos++;
        if (cells_taken == 0) first_cell_cycle = cycles;
        last_cell_cycle = cycles;
        cells_taken++;
      end

      frame_valid <= 1'b0;
      if (pending_records.size() > 0 && cell_pos == cell_total && chan_pos == chan_total &&
          !(frame_valid && frame_ready)) begin
        frame_valid <= 1'b1;
        frame <= record_of(pending_records[0]);
      end

      cell_valid <= 1'b0;
      if (cell_pos < cell_total && $urandom_range(99, 0) < cell_valid_pct) begin
        int m;
        m = m_of(current.flen);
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

  // Channel map values in the FFT's order: each row of channel c and bin n,
  // bins outermost, with the Doppler index bit-reversed
  longint chan_first_cycle;
  longint chan_last_cycle;
  longint chan_taken;

  function automatic int bit_reverse(int slot, int m);
    int reversed;
    reversed = 0;
    for (int b = 0; (1 << b) < m; b++) if (slot & (1 << b)) reversed |= m >> (b + 1);
    return reversed;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_valid <= 1'b0;
    end else begin
      if (chan_valid && chan_ready) begin
        chan_pos++;
        if (chan_taken == 0) chan_first_cycle = cycles;
        chan_last_cycle = cycles;
        chan_taken++;
      end

      chan_valid <= 1'b0;
      if (chan_pos < chan_total && $urandom_range(99, 0) < chan_valid_pct) begin
        int m;
        int slot;
        int row;
        m = m_of(current.flen);
        slot = chan_pos % m;
        row = chan_pos / m;
        chan_valid <= 1'b1;
        chan_data <= current.chan_values[((row % 4) * 256 + row / 4) * m + bit_reverse(slot, m)];
        chan_tag <= '{
            ctx: current.ctx,
            bin: RANGE_W'(row / 4),
            ch: CH_W'(row % 4),
            doppler: SYM_W'(slot),
            row_last: slot == m - 1,
            frame_last: chan_pos == chan_total - 1
        };
      end
    end
  end

  // Client-side monitor: every burst the map export issued, with its beats and response
  seen_burst_t seen[$];
  int w_index;
  int b_index;
  int frame_first;
  int err_pulses;
  longint w_run_cycle;
  bit w_in_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen.delete();
      w_index = 0;
      b_index = 0;
      frame_first = 0;
      err_pulses = 0;
      w_in_burst = 1'b0;
    end else begin
      cycles++;
      if (wr_req_valid[WR_CLIENT_MAP] && wr_req_ready[WR_CLIENT_MAP]) begin
        seen_burst_t burst;
        burst.addr = wr_req[WR_CLIENT_MAP].addr;
        burst.len = wr_req[WR_CLIENT_MAP].len;
        burst.grant_cycle = cycles;
        burst.b_cycle = -1;
        seen.push_back(burst);
      end

      // Beats of a burst must follow each other with no gap
      if (w_in_burst && !w_valid[WR_CLIENT_MAP]) fail("gap in the W beats of a map burst");
      if (w_valid[WR_CLIENT_MAP] && w_ready[WR_CLIENT_MAP]) begin
        if (w_index >= seen.size()) begin
          fail("W beat before its grant");
        end else begin
          seen[w_index].data.push_back(w_data[WR_CLIENT_MAP]);
          w_in_burst = !w_last[WR_CLIENT_MAP];
          if (w_last[WR_CLIENT_MAP]) begin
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

      if (b_valid[WR_CLIENT_MAP]) begin
        if (b_index >= w_index) begin
          fail("B before the burst was sent");
        end else begin
          seen[b_index].b_cycle = cycles;
          seen[b_index].resp = b_resp[WR_CLIENT_MAP];
          b_index++;
        end
      end

      if (axi_err) err_pulses++;
      if (hdr_done) check_frame();
    end
  end

  // One map of a frame (the power map or the channel map): its opening
  // header first, no row before that header's response, rows in order at
  // their documented addresses, then the final header after every row
  // response. Returns the number of rows checked.
  function automatic void check_map(frame_t f, int bursts[$], bit chan, bit axi_error);
    int rows;
    int m;
    int last;
    int map_errors;
    longint rows_last_b;
    logic [ADDR_W-1:0] header;
    string name;
    name = chan ? "channel map" : "map";
    m = m_of(f.flen);
    rows = f.headers_only ? 0 : (chan ? 1024 : 256);
    header = chan ? chan_hdr_addr(f) : hdr_addr(f);
    if (bursts.size() != rows + 2) begin
      fail($sformatf("frame %0d %s: %0d bursts, expected %0d", f.number, name, bursts.size(),
                     rows + 2));
      return;
    end
    last = bursts[rows+1];

    if (seen[bursts[0]].addr != header || seen[bursts[0]].len != 3)
      fail($sformatf("frame %0d %s: first burst at %h len %0d, expected the header at %h",
                     f.number, name, seen[bursts[0]].addr, seen[bursts[0]].len, header));
    if (rows > 0 && seen[bursts[1]].grant_cycle <= seen[bursts[0]].b_cycle)
      fail($sformatf("frame %0d %s: row granted before the open header's response", f.number, name));

    map_errors = 0;
    rows_last_b = seen[bursts[0]].b_cycle;
    for (int row = 0; row < rows; row++) begin
      seen_burst_t burst;
      logic [ADDR_W-1:0] expected_addr;
      int base_index;
      burst = seen[bursts[1+row]];
      if (chan) begin
        expected_addr = chan_row_addr(f, row % 4, row / 4);
        base_index = ((row % 4) * 256 + row / 4) * m;
      end else begin
        expected_addr = row_addr(f, row);
        base_index = row * m;
      end
      if (burst.addr != expected_addr || int'(burst.len) != m / 4 - 1) begin
        fail($sformatf("frame %0d %s row %0d: burst at %h len %0d, expected %h len %0d", f.number,
                       name, row, burst.addr, burst.len, expected_addr, m / 4 - 1));
        continue;
      end
      if (burst.b_cycle > rows_last_b) rows_last_b = burst.b_cycle;
      for (int beat = 0; beat < m / 4; beat++) begin
        logic [AXI_DATA_W-1:0] stored;
        stored = u_mem.peek(64'(burst.addr + ADDR_W'(16 * beat)));
        for (int index = 0; index < 4; index++) begin
          logic [31:0] expected;
          expected = chan ? f.chan_cells[base_index+4*beat+index] : f.cells[base_index+4*beat+index];
          if (lane(burst.data[beat], index) != expected && map_errors < 8) begin
            fail($sformatf("frame %0d %s row %0d cell %0d: sent %h, expected %h", f.number, name,
                           row, 4 * beat + index, lane(burst.data[beat], index), expected));
            if (chan)
              $display("  value %0d %0d at frame exponent %0d",
                       f.chan_values[base_index+4*beat+index].i,
                       f.chan_values[base_index+4*beat+index].q, f.frame_exp);
            map_errors++;
          end
          if (!burst.resp[1] && lane(stored, index) != expected && map_errors < 8) begin
            fail($sformatf("frame %0d %s row %0d cell %0d: memory holds %h, expected %h", f.number,
                           name, row, 4 * beat + index, lane(stored, index), expected));
            map_errors++;
          end
        end
      end
    end

    if (seen[last].addr != header || seen[last].len != 3)
      fail($sformatf("frame %0d %s: last burst at %h, expected the header at %h", f.number, name,
                     seen[last].addr, header));
    if (seen[last].grant_cycle <= rows_last_b)
      fail($sformatf("frame %0d %s: final header granted before the last row response", f.number,
                     name));
    if (seen[last].b_cycle >= cycles)
      fail($sformatf("frame %0d %s: done before the final header response", f.number, name));

    // Header words as sent, and as stored
    for (int word = 0; word < 16; word++) begin
      logic [31:0] open_word;
      logic [31:0] final_word;
      open_word  = lane(seen[bursts[0]].data[word/4], word % 4);
      final_word = lane(seen[last].data[word/4], word % 4);
      if (open_word != header_word(f, word, 1'b0, 1'b0, chan))
        fail($sformatf("frame %0d %s open header word %0d: %h, expected %h", f.number, name, word,
                       open_word, header_word(f, word, 1'b0, 1'b0, chan)));
      if (final_word != header_word(f, word, 1'b1, axi_error, chan))
        fail($sformatf("frame %0d %s final header word %0d: %h, expected %h", f.number, name,
                       word, final_word, header_word(f, word, 1'b1, axi_error, chan)));
      if (!seen[last].resp[1] && lane(u_mem.peek(64'(header + ADDR_W'(16 * (word / 4)))), word % 4)
          != header_word(f, word, 1'b1, axi_error, chan))
        fail($sformatf("frame %0d %s: stored header word %0d differs", f.number, name, word));
    end
  endfunction

  // Everything one frame wrote, checked when its final headers are
  // acknowledged. The final headers carry every error of the frame's earlier
  // bursts, because the unit writes them after the last row response.
  function automatic void check_frame();
    frame_t f;
    int map_bursts[$];
    int chan_bursts[$];
    int last;
    bit axi_error;
    if (sent.size() == 0) begin
      fail("header done with no frame outstanding");
      return;
    end
    f = sent.pop_front();
    last = seen.size() - 1;
    if (hdr_done_ctx != f.ctx)
      fail($sformatf("frame %0d: header done for context %0d", f.number, hdr_done_ctx));
    if (b_index != seen.size()) fail($sformatf("frame %0d: done before every B", f.number));

    for (int index = frame_first; index <= last; index++) begin
      if (f.chan_en && in_chan_region(f, seen[index].addr)) chan_bursts.push_back(index);
      else map_bursts.push_back(index);
    end

    axi_error = 1'b0;
    for (int index = frame_first; index <= last; index++) begin
      bit final_header;
      final_header = (map_bursts.size() > 1 && index == map_bursts[map_bursts.size()-1]) ||
          (chan_bursts.size() > 1 && index == chan_bursts[chan_bursts.size()-1]);
      if (!final_header && seen[index].resp[1]) axi_error = 1'b1;
    end

    check_map(f, map_bursts, 1'b0, axi_error);
    if (f.chan_en) check_map(f, chan_bursts, 1'b1, axi_error);
    else if (chan_bursts.size() != 0) fail($sformatf("frame %0d: channel map written", f.number));

    // One error pulse per failed burst of the frame
    begin
      int failed;
      failed = 0;
      for (int index = frame_first; index <= last; index++) if (seen[index].resp[1]) failed++;
      if (err_pulses != failed)
        fail($sformatf(
             "frame %0d: %0d error pulses for %0d failed bursts", f.number, err_pulses, failed));
      if (f.error_kind != ERR_NONE && failed == 0)
        fail($sformatf("frame %0d: injected error not seen", f.number));
    end
    err_pulses  = 0;
    frame_first = seen.size();
    u_mem.clear_error_ranges();
    frames_done++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && axi_err && sent.size() > 0 && axi_err_ctx != sent[0].ctx)
      fail($sformatf(
           "error pulse for context %0d during a frame of context %0d", axi_err_ctx, sent[0].ctx));
  end

  // Channel map values. Random ones have a random length, so every exponent
  // shows up, and with chan_chosen each row starts with the cases of the
  // rounding rule: ties both ways, the carry into 2048, both signs at the
  // limits, zero, and parts of very different size.
  localparam int NUM_CHOSEN = 20;
  localparam longint CHOSEN[NUM_CHOSEN][2] = '{
      '{0, 0},
      '{1, 0},
      '{-1, 0},
      '{2047, -2048},
      '{2048, 0},
      '{-2049, 0},
      '{4093, 0},
      '{4095, 0},
      '{-4097, 0},
      '{-4099, 1},
      '{4097, 3},
      '{8191, -8191},
      '{6141, 2},
      '{(1 << 29) - 1, 0},
      '{-(1 << 29), (1 << 29) - 1},
      '{12285, -12283},
      '{0, -2049},
      '{3, -5},
      '{1 << 20, 1},
      '{-(1 << 15) - (1 << 3), 7}
  };

  // A part of random length, from 0 to the full 30 bits of either sign
  function automatic logic signed [CHAN_VALUE_W-1:0] random_part();
    int length;
    longint magnitude;
    length = $urandom_range(CHAN_VALUE_W - 1, 0);
    magnitude = longint'({$urandom, $urandom} >> (64 - length));
    if (length == 0) magnitude = 0;
    if ($urandom_range(1, 0) == 1) return CHAN_VALUE_W'(-magnitude - 1);
    return CHAN_VALUE_W'(magnitude);
  endfunction

  function automatic void make_chan_values(ref frame_t f);
    int m;
    m = m_of(f.flen);
    if (!f.chan_en || f.headers_only) return;
    f.chan_values = new[1024 * m];
    f.chan_cells  = new[1024 * m];
    foreach (f.chan_values[index]) begin
      if (chan_chosen && index % m < NUM_CHOSEN) begin
        f.chan_values[index].i = CHAN_VALUE_W'(CHOSEN[index%m][0]);
        f.chan_values[index].q = CHAN_VALUE_W'(CHOSEN[index%m][1]);
      end else begin
        f.chan_values[index].i = random_part();
        f.chan_values[index].q = random_part();
      end
      f.chan_cells[index] = expected_cell(f.chan_values[index], int'(f.frame_exp));
    end
  endfunction

  // Build a frame and its context state, then queue its record
  task automatic queue_frame(int number);
    frame_t f;
    int m;
    f.number = number;
    f.ctx = CTX_W'(number % NUM_CTX);
    case (flen_choice)
      0: f.flen = FLEN_128;
      1: f.flen = FLEN_256;
      2: f.flen = FLEN_512;
      default: f.flen = lh_flen_e'($urandom_range(2, 0));
    endcase
    f.frame_exp = EXP_W'($urandom_range(255, 0));
    f.headers_only = ($urandom_range(99, 0) < headers_only_pct);
    f.seq = $urandom;
    f.range_start = BIN_W'($urandom_range(RANGE_START_MAX, 0));
    f.ctx_flags = {27'h0, $urandom_range(1, 0) == 1, 3'b000, 1'b0} |
        (f.headers_only ? 32'h2 : 32'h0);
    f.dropped = 16'($urandom);
    f.map_base = map_base;
    f.chan_base = chan_base;
    f.stamp = {$urandom, $urandom};
    f.chan_en = ($urandom_range(99, 0) < chan_pct);
    if (f.chan_en) begin
      if (frame_exp_choice == -1000) f.frame_exp = EXP_W'(int'($urandom_range(228, 0)) - 128);
      else f.frame_exp = EXP_W'(frame_exp_choice);
    end
    m = m_of(f.flen);
    f.cells = new[f.headers_only ? 0 : 256 * m];
    foreach (f.cells[index]) f.cells[index] = $urandom;
    make_chan_values(f);

    f.error_kind = ERR_NONE;
    if ($urandom_range(99, 0) < error_pct) begin
      if (f.chan_en && $urandom_range(1, 0) == 1)
        f.error_kind = f.headers_only ? ERR_CHAN_OPEN : $urandom_range(ERR_CHAN_OPEN, ERR_CHAN_ROW);
      else
        f.error_kind = f.headers_only ? $urandom_range(ERR_CLOSE, ERR_OPEN) :
            $urandom_range(ERR_CLOSE, ERR_ROW);
    end

    // Context state is set while an earlier frame may still be running in another context
    while (sent.size() > 1) @(posedge clk);
    ctx_cfg[f.ctx].seq = f.seq;
    ctx_cfg[f.ctx].range_start = f.range_start;
    ctx_cfg[f.ctx].chan_en = f.chan_en;
    ctx_cfg[f.ctx].stamp = f.stamp;
    ctx_flags[f.ctx] = lh_frame_flags_t'(f.ctx_flags);
    ctx_dropped[f.ctx] = f.dropped;
    sent.push_back(f);
    pending_records.push_back(f);
  endtask

  // The final-header error is injected once the open header has its response
  int close_error_frame = -1;

  always @(posedge clk) begin
    if (rst_n && sent.size() > 0 && sent[0].error_kind == ERR_CLOSE && sent[0].number != close_error_frame &&
        seen.size() > frame_first && seen[frame_first].b_cycle > 0) begin
      u_mem.add_error_range(hdr_addr(sent[0]), hdr_addr(sent[0]) + 64, AXI_RESP_SLVERR, 1'b1, 1'b0);
      close_error_frame = sent[0].number;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "m128";
    num_frames = 4;
    reset_test = 1'b0;
    flen_choice = 0;
    headers_only_pct = 0;
    error_pct = 0;
    cell_valid_pct = 90;
    frames_done = 0;
    background_pct = 0;
    cells_taken = 0;
    ctx_cfg = '0;
    ctx_flags = '0;
    ctx_dropped = '0;
    map_base = {8'($urandom_range(254, 1)), 12'($urandom), 20'h0} |
        (40'($urandom_range(255, 0)) << 12);
    chan_base = map_base + 40'h100_0000 + (40'($urandom_range(255, 0)) << 12);
    chan_pct = 0;
    chan_valid_pct = 90;
    chan_chosen = 1'b0;
    chan_taken = 0;
    frame_exp_choice = -1000;
    u_mem.set_latency(4, 80);
    case (test_name)
      "m128": begin
        num_frames = 5;
        flen_choice = 0;
        headers_only_pct = 20;
      end
      "m256": begin
        num_frames = 3;
        flen_choice = 1;
        background_pct = 30;
      end
      "m512": begin
        num_frames = 2;
        flen_choice = 2;
        cell_valid_pct = 100;
        u_mem.set_ready(100, 100, 100);
      end
      "headers_only": begin
        num_frames = 8;
        flen_choice = 3;
        headers_only_pct = 70;
      end
      "errors": begin
        num_frames = 8;
        flen_choice = 0;
        headers_only_pct = 25;
        error_pct = 75;
        background_pct = 20;
      end
      "slow_memory": begin
        num_frames = 3;
        flen_choice = 3;
        cell_valid_pct = 100;
        u_mem.set_latency(100, 300);
        u_mem.set_ready(30, 30, 30);
        u_mem.set_valid(50, 50);
      end
      "reset": begin
        num_frames  = 3;
        flen_choice = 0;
        error_pct   = 30;
        reset_test  = 1'b1;
      end
      "chan_m128": begin
        num_frames = 4;
        flen_choice = 0;
        chan_pct = 100;
        chan_chosen = 1'b1;
        background_pct = 20;
      end
      "chan_mixed": begin
        num_frames = 6;
        flen_choice = 3;
        chan_pct = 60;
        headers_only_pct = 25;
        cell_valid_pct = 40;
        chan_valid_pct = 70;
      end
      "chan_m512": begin
        num_frames = 2;
        flen_choice = 2;
        chan_pct = 100;
        cell_valid_pct = 25;
        chan_valid_pct = 100;
        u_mem.set_ready(100, 100, 100);
      end
      "chan_clamp": begin
        num_frames = 3;
        flen_choice = 0;
        chan_pct = 100;
        chan_chosen = 1'b1;
        frame_exp_choice = -128;
      end
      "chan_errors": begin
        num_frames = 8;
        flen_choice = 0;
        chan_pct = 100;
        headers_only_pct = 25;
        error_pct = 80;
        background_pct = 20;
      end
      "chan_slow_memory": begin
        num_frames = 3;
        flen_choice = 3;
        chan_pct = 100;
        cell_valid_pct = 100;
        chan_valid_pct = 100;
        u_mem.set_latency(100, 300);
        u_mem.set_ready(30, 30, 30);
        u_mem.set_valid(50, 50);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in the middle of the second frame's rows, then start over
    if (reset_test) begin
      queue_frame(100);
      queue_frame(101);
      while (!(frames_done == 1 && seen.size() > frame_first + 40)) @(posedge clk);
      repeat ($urandom_range(40, 0)) @(posedge clk);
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
    repeat (50) @(posedge clk);

    if (busy) fail("busy after the last frame");
    if (background_done != background_sent) fail("background bursts left unanswered");

    // With cells offered every cycle and a fast memory, the row banks keep up
    if (test_name == "m512" && real'(cells_taken) < 0.98 * real'(last_cell_cycle - first_cell_cycle + 1))
      fail($sformatf(
           "%0d cells took %0d cycles", cells_taken, last_cell_cycle - first_cell_cycle + 1));
    // A channel map value every cycle at the peak rate of 0.25 beat per
    // clock, beside the power map at a quarter of that, with a fast memory
    if (test_name == "chan_m512" && real'(chan_taken) < 0.98 * real'(chan_last_cycle - chan_first_cycle + 1))
      fail($sformatf(
           "%0d channel map values took %0d cycles", chan_taken, chan_last_cycle - chan_first_cycle + 1));
    if (chan_pct > 0 && chan_taken == 0) fail("no channel map value taken");
    if (outstanding) fail("bursts outstanding after the last frame");
    if (seen.size() != frame_first) fail("bursts after the last header");
    $display("%0d frames, %0d map bursts, %0d background bursts, %0d cells in %0d cycles",
             frames_done, seen.size(), background_sent, cells_taken,
             last_cell_cycle - first_cell_cycle + 1);
    if (chan_taken > 0)
      $display("%0d channel map values in %0d cycles", chan_taken,
               chan_last_cycle - chan_first_cycle + 1);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_mapx: %0d errors", errors);
    $finish;
  end

  // Busy from the record to the header done
  always @(posedge clk) begin
    if (rst_n && frame_valid && frame_ready && busy) fail("record taken while busy");
  end

  initial begin
    repeat (1500000) @(posedge clk);
    $fatal(1, "tb_mapx: cycle watchdog");
  end

endmodule
