// Tracker fetch: list header, entries and the measurement RAM
//
// A job reads the list header, sends its fields to the writer and checks it.
// A good list then has its entries read in bursts, converted to measurements
// and written into the RAM in list order as the beats return. After the last
// entry the header is read again to catch a list that was rewritten during
// the job, and the outcome goes to control once every read has returned.
module lh_trk_fetch
  import lh_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic                     i_job_start,
    input lh_trk_job_t              i_job,
    input lh_trk_cfg_t              i_cfg,
    input logic        [TIME_W-1:0] i_last_ts,
    input logic                     i_last_ts_valid,
    input logic                     i_abort,

    // AR and R channels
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

    // Header fields and outcome
    output logic                 o_info_valid,
    output lh_trk_list_info_t    o_info,
    output logic                 o_done,
    output lh_trk_fetch_result_t o_result,

    // Measurement read port
    input  logic                       i_meas_rd_en,
    input  logic         [ENTRY_W-1:0] i_meas_rd_addr,
    output lh_trk_meas_t               o_meas_rd_data,

    output logic o_axi_error
);

  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_STRB_W);
  localparam int PAGE_LOG2 = 12;
  localparam int PAGE_BEATS_W = PAGE_LOG2 - BEAT_BYTES_LOG2;
  localparam int READS_W = $clog2(MAX_READS + 1);
  localparam int BEATS_W = $clog2(MAX_BURST + 1);
  localparam int HDR_BEAT_W = $clog2(HDR_BEATS);
  localparam int MEAS_W = $bits(lh_trk_meas_t);
  localparam int DIFF_W = TIME_W + 1;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_BYTES_LOG2);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [31:0] M_128 = 32'd128;
  localparam logic [31:0] M_256 = 32'd256;
  localparam logic [31:0] M_512 = 32'd512;

  typedef enum logic [2:0] {
    S_IDLE,
    S_HEAD,
    S_DIFF,
    S_CHECK,
    S_ENTRIES,
    S_RECHECK,
    S_DRAIN
  } state_e;

  state_e state_r;
  logic abort_r;
  logic stop;

  // Read issue
  logic ar_valid_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic [AXI_LEN_W-1:0] ar_len_r;
  logic [READS_W-1:0] bursts_r;
  logic head_issued_r;
  logic [COUNT_W-1:0] left_r;
  logic [ADDR_W-1:0] entry_addr_r;
  logic [PAGE_BEATS_W:0] page_room;
  logic [BEATS_W-1:0] entry_beats;
  logic ar_free;
  logic grant_head;
  logic grant_entry;
  logic grant;
  logic [ADDR_W-1:0] list_base;

  // Read return
  logic rready_r;
  logic r_fire;
  logic r_error;
  logic r_valid_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic [31:0] r_word[WORDS_PER_BEAT];
  logic burst_err_r;
  logic axi_error_r;
  logic err_r;

  // Header fields and checks
  logic [HDR_BEAT_W-1:0] head_beat_r;
  logic head_last;
  logic head_err_r;
  logic bad_r;
  logic overflow_r;
  logic [SEQ_W-1:0] seq_r;
  logic [COUNT_W-1:0] count_r;
  logic [FIELD10_W-1:0] m_r;
  logic [FIELD10_W-1:0] range_start_r;
  logic [1:0] m_shift_r;
  logic [TIME_W-1:0] ts_r;
  logic [DIFF_W-1:0] diff_r;
  logic order;
  logic gap;
  logic order_r;
  logic gap_r;
  logic [DT_W-1:0] dt_r;
  logic input_bad_r;
  logic recheck_valid_r;
  logic stale_r;
  logic all_read_r;

  // Info record
  logic info_valid_r;
  logic open_r;
  logic info_sent_r;

  // Entries
  logic [COUNT_W-1:0] received_r;
  logic [COUNT_W-1:0] skipped_r;
  logic entry_beat;
  logic [15:0] row;
  logic [15:0] doppler;
  logic row_bad;
  logic doppler_bad;
  logic skip;
  lh_trk_meas_t meas;

  // RAM write stage
  logic wr_en_r;
  logic [ENTRY_W-1:0] wr_addr_r;
  lh_trk_meas_t wr_data_r;
  logic ram_ce;
  logic [ENTRY_W-1:0] ram_addr;
  logic [MEAS_W-1:0] ram_rdata;

  // Outcome
  logic done_r;
  lh_trk_fetch_result_t result_r;
  lh_trk_fetch_result_t result;
  logic drained;
  logic complete;

  assign stop = abort_r || i_abort;
  assign list_base = {i_job.list_addr, ADDR_LO'(0)};

  // Read issue
  assign page_room = (PAGE_BEATS_W + 1)'(1 << PAGE_BEATS_W)
      - (PAGE_BEATS_W + 1)'(entry_addr_r[PAGE_LOG2-1:BEAT_BYTES_LOG2]);

  always_comb begin
    entry_beats = BEATS_W'(MAX_BURST);
    if (left_r < COUNT_W'(MAX_BURST)) entry_beats = BEATS_W'(left_r);
    if (page_room < (PAGE_BEATS_W + 1)'(entry_beats)) entry_beats = BEATS_W'(page_room);
  end

  // An error beat on the bus blocks the grant in its own cycle, so no read
  // leaves after the first error response.
  assign ar_free = !ar_valid_r || i_axi_arready;
  assign grant = ar_free && !stop && !err_r && !r_error && bursts_r < READS_W'(MAX_READS);
  assign grant_head = grant && (state_r == S_HEAD || state_r == S_RECHECK) && !head_issued_r;
  assign grant_entry = grant && state_r == S_ENTRIES && left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (grant_head || grant_entry) begin
      ar_valid_r <= 1'b1;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_head) begin
      ar_addr_r <= list_base;
      ar_len_r  <= AXI_LEN_W'(HDR_BEATS - 1);
    end else if (grant_entry) begin
      ar_addr_r <= entry_addr_r;
      ar_len_r  <= AXI_LEN_W'(entry_beats - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_CHECK) begin
      left_r <= count_r;
      entry_addr_r <= list_base + ADDR_W'(HDR_BYTES);
    end else if (grant_entry) begin
      left_r <= left_r - COUNT_W'(entry_beats);
      entry_addr_r <= entry_addr_r + (ADDR_W'(entry_beats) << BEAT_BYTES_LOG2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_r <= '0;
    end else begin
      bursts_r <= bursts_r + READS_W'(grant_head || grant_entry) - READS_W'(r_fire && i_axi_rlast);
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid = AXI_ID_READ;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;

  // Read return
  assign r_fire = i_axi_rvalid && rready_r;
  assign r_error = r_fire && i_axi_rresp != AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
      r_valid_q <= 1'b0;
      burst_err_r <= 1'b0;
      axi_error_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_q <= r_fire;
      if (r_fire) burst_err_r <= i_axi_rlast ? 1'b0 : burst_err_r || r_error;
      axi_error_r <= r_fire && i_axi_rlast && (burst_err_r || r_error);
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) r_data_q <= i_axi_rdata;
  end

  always_comb begin
    for (int w = 0; w < WORDS_PER_BEAT; w++) r_word[w] = r_data_q[32*w+:32];
  end

  assign o_axi_rready = rready_r && i_rst_n;
  assign o_axi_error  = axi_error_r;

  // Set from the bus beat, so it already covers the beat in the return register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) err_r <= 1'b0;
    else if (state_r != S_IDLE && r_error) err_r <= 1'b1;
  end

  // Header beats
  assign head_last = r_valid_q && head_beat_r == HDR_BEAT_W'(HDR_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start || state_r == S_CHECK) begin
      head_beat_r <= '0;
    end else if (r_valid_q && (state_r == S_HEAD || state_r == S_RECHECK)) begin
      head_beat_r <= head_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      head_err_r <= 1'b0;
      bad_r <= 1'b0;
      overflow_r <= 1'b0;
      seq_r <= '0;
      count_r <= '0;
      m_r <= '0;
      range_start_r <= '0;
      m_shift_r <= '0;
      ts_r <= '0;
    end else if (r_valid_q && state_r == S_HEAD) begin
      if (err_r) head_err_r <= 1'b1;
      unique case (head_beat_r)
        2'd0: begin
          seq_r <= r_word[LW_SEQ];
          count_r <= COUNT_W'(r_word[LW_COUNT]);
          overflow_r <= r_word[LW_FLAGS][LIST_FLAG_OVERFLOW];
          if (r_word[LW_MAGIC] != LIST_MAGIC || !r_word[LW_FLAGS][LIST_FLAG_VALID] ||
              r_word[LW_FLAGS][LIST_FLAG_ABORTED] || r_word[LW_FLAGS][LIST_FLAG_AXI_ERROR] ||
              r_word[LW_FLAGS][LIST_FLAG_HEADERS_ONLY] || r_word[LW_COUNT] > 32'(ENTRY_MAX))
            bad_r <= 1'b1;
        end
        2'd1: begin
          m_r <= FIELD10_W'(r_word[LW_M-4]);
          range_start_r <= FIELD10_W'(r_word[LW_RANGE_START-4]);
          unique case (r_word[LW_M-4])
            M_512:   m_shift_r <= 2'd0;
            M_256:   m_shift_r <= 2'd1;
            M_128:   m_shift_r <= 2'd2;
            default: bad_r <= 1'b1;
          endcase
          if (r_word[LW_RANGE_START-4] > 32'(RANGE_START_MAX)) bad_r <= 1'b1;
        end
        2'd3: ts_r <= {r_word[LW_TIME_HI-12], r_word[LW_TIME_LO-12]};
        default: ;
      endcase
    end
  end

  // Time-stamp checks, the subtract and the compares in separate cycles
  assign order = i_last_ts_valid && (diff_r[TIME_W] || diff_r[TIME_W-1:0] == '0);
  assign gap = i_last_ts_valid &&
      (diff_r[TIME_W-1:DT_W] != '0 || diff_r[DT_W-1:0] > i_cfg.gap_limit);

  always_ff @(posedge i_clk) begin
    if (state_r == S_DIFF) diff_r <= {1'b0, ts_r} - {1'b0, i_last_ts};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      order_r <= 1'b0;
      gap_r <= 1'b0;
      dt_r <= '0;
      input_bad_r <= 1'b0;
    end else if (state_r == S_CHECK && !head_err_r) begin
      order_r <= order;
      gap_r <= gap;
      dt_r <= (i_last_ts_valid && !gap) ? diff_r[DT_W-1:0] : '0;
      input_bad_r <= bad_r || order;
    end
  end

  // Second header read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      recheck_valid_r <= 1'b0;
      stale_r <= 1'b0;
    end else if (r_valid_q && state_r == S_RECHECK && !stop) begin
      if (head_beat_r == '0) recheck_valid_r <= r_word[LW_FLAGS][LIST_FLAG_VALID];
      if (head_last && !err_r) begin
        stale_r <= !recheck_valid_r || {r_word[LW_TIME_HI-12], r_word[LW_TIME_LO-12]} != ts_r;
      end
    end
  end

  // Entry conversion
  assign entry_beat = r_valid_q && state_r == S_ENTRIES;
  assign row = r_word[0][15:0];
  assign doppler = r_word[0][31:16];
  assign row_bad = row >= 16'(ROWS);

  always_comb begin
    unique case (m_shift_r)
      2'd1:    doppler_bad = doppler >= 16'd256;
      2'd2:    doppler_bad = doppler >= 16'd128;
      default: doppler_bad = doppler >= 16'd512;
    endcase
  end

  assign skip = row_bad || doppler_bad;

  // For M below 512 the shifted bin index is already the wrapped velocity
  always_comb begin
    meas = '0;
    if (!skip) begin
      meas.valid = 1'b1;
      meas.z_r   = range_start_r + ZR_W'(row[7:0]);
      meas.z_v   = ZV_W'(doppler[ZV_W-1:0] << m_shift_r);
      meas.power = r_word[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      received_r <= '0;
      skipped_r  <= '0;
    end else if (entry_beat) begin
      received_r <= received_r + 1'b1;
      if (skip && !err_r) skipped_r <= skipped_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= entry_beat && !err_r && !stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_beat) begin
      wr_addr_r <= ENTRY_W'(received_r);
      wr_data_r <= meas;
    end
  end

  // Measurement RAM, written only while entries return and read only after
  // the done pulse
  assign ram_ce   = wr_en_r || i_meas_rd_en;
  assign ram_addr = wr_en_r ? wr_addr_r : i_meas_rd_addr;

  lh_ram_sp #(
      .DEPTH(ENTRY_MAX),
      .WIDTH(MEAS_W)
  ) u_meas (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (wr_en_r),
      .i_addr (ram_addr),
      .i_wdata(wr_data_r),
      .o_rdata(ram_rdata)
  );

  assign o_meas_rd_data = lh_trk_meas_t'(ram_rdata);

  // Job sequence
  assign drained = bursts_r == '0 && !r_valid_q && !wr_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      abort_r <= 1'b0;
      head_issued_r <= 1'b0;
      all_read_r <= 1'b0;
    end else begin
      if (i_job_start) abort_r <= i_abort;
      else if (i_abort && state_r != S_IDLE) abort_r <= 1'b1;

      if (grant_head) head_issued_r <= 1'b1;

      unique case (state_r)
        S_IDLE: begin
          if (i_job_start) begin
            state_r <= S_HEAD;
            head_issued_r <= 1'b0;
            all_read_r <= 1'b0;
          end
        end
        S_HEAD: begin
          if (stop) state_r <= S_DRAIN;
          else if (head_last) state_r <= S_DIFF;
        end
        S_DIFF: begin
          state_r <= stop ? S_DRAIN : S_CHECK;
        end
        S_CHECK: begin
          head_issued_r <= 1'b0;
          if (stop || head_err_r || bad_r || order) begin
            state_r <= S_DRAIN;
          end else if (count_r == '0) begin
            state_r <= S_RECHECK;
            all_read_r <= 1'b1;
          end else begin
            state_r <= S_ENTRIES;
          end
        end
        S_ENTRIES: begin
          if (stop || err_r) begin
            state_r <= S_DRAIN;
          end else if (received_r == count_r) begin
            state_r <= S_RECHECK;
            all_read_r <= 1'b1;
          end
        end
        S_RECHECK: begin
          if (stop || err_r || head_last) state_r <= S_DRAIN;
        end
        S_DRAIN: begin
          if (drained) state_r <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Info record. An abort before the header has returned sends it at once
  // with open clear, and the header beats that come later are dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r <= 1'b0;
      open_r <= 1'b0;
      info_sent_r <= 1'b0;
    end else begin
      info_valid_r <= 1'b0;
      if (i_job_start) begin
        info_sent_r <= 1'b0;
      end else if (state_r == S_HEAD && (stop || head_last)) begin
        info_valid_r <= 1'b1;
        open_r <= !stop;
        info_sent_r <= 1'b1;
      end
    end
  end

  always_comb begin
    o_info = '0;
    o_info.open = open_r;
    if (open_r && !head_err_r) begin
      o_info.seq = seq_r;
      o_info.time_stamp = ts_r;
      o_info.m = m_r;
      o_info.range_start = range_start_r;
    end
  end

  assign o_info_valid = info_valid_r;

  // Outcome. An abort in the cycle the job ends still counts.
  assign complete = all_read_r && !err_r && !stop;

  always_comb begin
    result = '0;
    result.input_bad = input_bad_r;
    result.order = order_r;
    result.stale = stale_r;
    result.axi_error = err_r;
    result.aborted = stop;
    result.usable = !input_bad_r && !stale_r && !err_r && !stop;
    result.overflow = overflow_r && open_r && !head_err_r;
    result.fresh = !i_last_ts_valid || gap_r;
    result.gap = gap_r;
    result.dt = dt_r;
    result.m_shift = m_shift_r;
    if (complete) begin
      result.entries = count_r;
      result.skipped = skipped_r;
      result.format  = skipped_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      result_r <= '0;
    end else begin
      done_r <= state_r == S_DRAIN && drained;
      if (state_r == S_DRAIN && drained) result_r <= result;
    end
  end

  assign o_done   = done_r;
  assign o_result = result_r;

  logic unused;
  assign unused = ^{i_job.track_addr, i_cfg, i_axi_rid};

`ifndef SYNTHESIS
  // Quiet bus in reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_arvalid && !o_axi_rready);

  // Burst shape
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_arlen < AXI_LEN_W'(MAX_BURST));
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> int'(o_axi_araddr[PAGE_LOG2-1:BEAT_BYTES_LOG2]) + int'(o_axi_arlen)
                      < (1 << PAGE_BEATS_W));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_araddr, o_axi_arlen}
  ));

  // Reads in flight
  a_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bursts_r <= READS_W'(MAX_READS));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> bursts_r != '0);
  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> i_axi_rid == AXI_ID_READ);
  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_beat |-> received_r < count_r);

  // Job events
  logic done_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) done_sent_r <= 1'b0;
    else if (o_done) done_sent_r <= 1'b1;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_start |-> state_r == S_IDLE && bursts_r == '0 && !done_r);
  a_info_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_HEAD && (stop || head_last) |-> !info_sent_r);
  a_done_after_info :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> info_sent_r && !o_info_valid);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !done_sent_r);
  a_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_en_r && i_meas_rd_en));
`endif

endmodule
