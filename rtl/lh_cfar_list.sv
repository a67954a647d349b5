// Detection list writer: opening header, entries and final header of a frame
//
// Each frame opens with a header write with VALID clear. Detections below the
// cap have their two sums converted to binary32 and queue as one beat per
// entry, and the queue drains in bursts that end on 256-byte lines once the
// opening header has its response. Detections past the cap are only counted.
// The final header follows the response of the last entry.
module lh_cfar_list
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame records
    input  logic         i_frame_valid,
    output logic         o_frame_ready,
    input  lh_be_frame_t i_frame,

    // Detections of the current frame, then its done pulse
    input  logic    i_det_valid,
    output logic    o_det_ready,
    input  lh_det_t i_det,
    input  logic    i_det_done,

    // Settings and per-context state
    input logic            [ ADDR_W-1:0] i_list_base,
    input lh_ctx_cfg_t     [NUM_CTX-1:0] i_ctx_cfg,
    input lh_frame_flags_t [NUM_CTX-1:0] i_ctx_flags,

    // Master port client
    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output lh_axi_req_t                  o_wr_req,
    output logic                         o_w_valid,
    input  logic                         i_w_ready,
    output logic        [AXI_DATA_W-1:0] o_w_data,
    output logic                         o_w_last,
    input  logic                         i_b_valid,
    input  logic        [           1:0] i_b_resp,

    output logic             o_hdr_done,
    output logic [CTX_W-1:0] o_hdr_done_ctx,
    output logic             o_overflow,
    output logic [CTX_W-1:0] o_overflow_ctx,
    output logic             o_axi_err,
    output logic [CTX_W-1:0] o_axi_err_ctx,
    output logic             o_busy
);

  localparam int HDR_WORDS = LIST_HDR_BYTES / 4;
  localparam int HDR_BEATS = LIST_HDR_BYTES / AXI_STRB_W;
  localparam int BEAT_LSB = $clog2(AXI_STRB_W);
  localparam int LINE_BEATS = 16;
  localparam int LINE_BEAT_W = $clog2(LINE_BEATS);
  localparam int BURST_COUNT_W = LINE_BEAT_W + 1;
  localparam int QUEUE_DEPTH = LINE_BEATS;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int FLOAT_STAGES = 5;
  localparam int FLIGHT_W = $clog2(FLOAT_STAGES + 1);
  localparam int OFFSET_W = $clog2(LIST_HDR_BYTES + DET_CAP_MAX * LIST_ENTRY_BYTES);
  localparam int FOUND_W = RANGE_W + SYM_W + 1;
  localparam int FLOAT_SCALE_W = EXP_W + 2;
  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int PENDING_W = 5;


  typedef enum logic [2:0] {
    S_IDLE,
    S_OPEN,
    S_OPEN_WAIT,
    S_ENTRIES,
    S_CLOSE,
    S_CLOSE_WAIT,
    S_DONE
  } state_e;

  // Frame state
  state_e state_r;
  logic frame_take;
  logic [CTX_W-1:0] ctx_r;
  logic headers_only_r;
  lh_flen_e flen_r;
  logic [SEQ_W-1:0] seq_r;
  logic [STAMP_W-1:0] stamp_r;
  logic [BIN_W-1:0] range_start_r;
  logic [DET_CAP_W-1:0] det_cap_r;
  logic [ADDR_W-1:0] region_base_r;
  logic signed [FLOAT_SCALE_W-1:0] frame_scale;
  logic signed [FLOAT_SCALE_W-1:0] scale_r;
  logic frame_err_r;
  logic axi_err_r;

  // Detections
  logic det_window;
  logic det_take;
  logic cap_reached;
  logic dets_done_r;
  logic [FOUND_W-1:0] found_r;
  logic [DET_CAP_W-1:0] kept_r;
  logic overflow_r;
  logic overflow_pulse_r;

  // Conversion
  logic convert;
  logic [FLIGHT_W-1:0] in_flight_r;
  logic range_out_valid;
  logic doppler_out_valid;
  logic [CELL_W-1:0] range_float;
  logic [CELL_W-1:0] doppler_float;
  logic [RANGE_W-1:0] out_row;
  logic [SYM_W-1:0] out_doppler;
  logic [CELL_W-1:0] out_power;
  logic [AXI_DATA_W-1:0] entry_beat;
  logic converted_all;

  // Entry queue
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [AXI_DATA_W-1:0] queue_rdata;

  // Burst jobs
  logic job_active_r;
  logic job_header_r;
  logic [AXI_LEN_W-1:0] job_len_r;
  logic granted_r;
  logic req_valid_r;
  lh_axi_req_t req_r;
  logic [AXI_LEN_W-1:0] w_beat_r;
  logic [OFFSET_W-1:0] entry_offset_r;
  logic [BURST_COUNT_W-1:0] line_room;
  logic [BURST_COUNT_W-1:0] entry_beats;
  logic start_open;
  logic start_close;
  logic entries_final;
  logic start_entries;
  logic job_start;
  logic grant;
  logic w_take;
  logic b_error;
  logic [PENDING_W-1:0] b_pending_r;

  // Headers
  lh_frame_flags_t close_flags;
  logic [31:0] hdr_flags_r;
  logic [31:0] hdr_written_r;
  logic [31:0] hdr_found_r;
  logic [HDR_WORDS-1:0][31:0] hdr_words;
  logic [AXI_DATA_W-1:0] hdr_beat;

  // Frame control
  assign o_frame_ready = (state_r == S_IDLE) && i_rst_n;
  assign frame_take = i_frame_valid && o_frame_ready;
  assign converted_all = dets_done_r && in_flight_r == '0;

  assign start_open = (state_r == S_OPEN) && !job_active_r;
  assign start_close = (state_r == S_CLOSE) && !job_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE: if (frame_take) state_r <= S_OPEN;
        S_OPEN: if (!job_active_r) state_r <= S_OPEN_WAIT;
        S_OPEN_WAIT:
        if (!job_active_r && b_pending_r == '0) state_r <= headers_only_r ? S_CLOSE : S_ENTRIES;
        S_ENTRIES:
        if (converted_all && queue_empty && !job_active_r && b_pending_r == '0) state_r <= S_CLOSE;
        S_CLOSE: if (!job_active_r) state_r <= S_CLOSE_WAIT;
        S_CLOSE_WAIT: if (!job_active_r && b_pending_r == '0) state_r <= S_DONE;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r          <= '0;
      headers_only_r <= 1'b0;
    end else if (frame_take) begin
      ctx_r          <= i_frame.ctx;
      headers_only_r <= i_frame.headers_only;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      flen_r        <= i_frame.flen;
      seq_r         <= i_ctx_cfg[i_frame.ctx].seq;
      stamp_r       <= i_ctx_cfg[i_frame.ctx].stamp;
      range_start_r <= i_ctx_cfg[i_frame.ctx].range_start;
      det_cap_r     <= i_ctx_cfg[i_frame.ctx].cfar.det_cap;
      region_base_r <= i_list_base + ADDR_W'({i_frame.ctx, 15'h0});
    end
  end

  // Sums are worth 2^(2E - 4) each
  assign frame_scale = (FLOAT_SCALE_W'(i_frame.frame_exp) <<< 1) - FLOAT_SCALE_W'(4);

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      scale_r <= frame_scale;
    end
  end

  // Detections: the first DET_CAP become entries, the rest are counted
  assign cap_reached = (kept_r == det_cap_r);
  assign det_window = (state_r inside {S_OPEN, S_OPEN_WAIT, S_ENTRIES}) && !headers_only_r &&
      !dets_done_r;
  assign o_det_ready = det_window && (cap_reached ||
      (int'(queue_count) + int'(in_flight_r) < QUEUE_DEPTH));
  assign det_take = i_det_valid && o_det_ready;
  assign convert = det_take && !cap_reached;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dets_done_r      <= 1'b0;
      found_r          <= '0;
      kept_r           <= '0;
      overflow_r       <= 1'b0;
      overflow_pulse_r <= 1'b0;
    end else begin
      overflow_pulse_r <= 1'b0;
      if (frame_take) begin
        dets_done_r <= i_frame.headers_only;
        found_r     <= '0;
        kept_r      <= '0;
        overflow_r  <= 1'b0;
      end else begin
        if (i_det_done) dets_done_r <= 1'b1;
        if (det_take) found_r <= found_r + 1'b1;
        if (convert) kept_r <= kept_r + 1'b1;
        if (det_take && cap_reached && !overflow_r) begin
          overflow_r <= 1'b1;
          overflow_pulse_r <= 1'b1;
        end
      end
    end
  end

  assign o_overflow = overflow_pulse_r && i_rst_n;
  assign o_overflow_ctx = ctx_r;

  // Sums to binary32
  lh_float #(
      .VALUE_W(CFAR_SUM_W),
      .EXP2_W (FLOAT_SCALE_W),
      .TAG_W  (RANGE_W + SYM_W)
  ) u_range_float (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(convert),
      .i_value(i_det.range_sum),
      .i_scale(scale_r),
      .i_tag  ({i_det.row, i_det.doppler}),
      .o_valid(range_out_valid),
      .o_data (range_float),
      .o_tag  ({out_row, out_doppler})
  );

  lh_float #(
      .VALUE_W(CFAR_SUM_W),
      .EXP2_W (FLOAT_SCALE_W),
      .TAG_W  (CELL_W)
  ) u_doppler_float (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(convert),
      .i_value(i_det.doppler_stat),
      .i_scale(scale_r),
      .i_tag  (i_det.power),
      .o_valid(doppler_out_valid),
      .o_data (doppler_float),
      .o_tag  (out_power)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_flight_r <= '0;
    else in_flight_r <= in_flight_r + FLIGHT_W'(convert) - FLIGHT_W'(range_out_valid);
  end

  assign entry_beat = {
    doppler_float, range_float, out_power, 7'h0, out_doppler, {(16 - RANGE_W) {1'b0}}, out_row
  };

  // Entry queue, one beat per entry
  lh_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (range_out_valid),
      .i_wdata(entry_beat),
      .i_pop  (queue_pop),
      .o_rdata(queue_rdata),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queue_count)
  );

  // Entry bursts end on 256-byte lines, so none crosses a 4 KB boundary. A
  // burst waits for a full line except at the end of the frame's entries.
  assign line_room = BURST_COUNT_W'(LINE_BEATS) -
      BURST_COUNT_W'(entry_offset_r[BEAT_LSB+:LINE_BEAT_W]);
  assign entry_beats = (BURST_COUNT_W'(queue_count) >= line_room) ? line_room :
      BURST_COUNT_W'(queue_count);
  assign entries_final = converted_all || (cap_reached && in_flight_r == '0);
  assign start_entries = (state_r == S_ENTRIES) && !job_active_r && !queue_empty &&
      ((BURST_COUNT_W'(queue_count) >= line_room) || entries_final);
  assign job_start = start_open || start_close || start_entries;
  assign grant = req_valid_r && i_wr_req_ready;

  always_ff @(posedge i_clk) begin
    if (frame_take) entry_offset_r <= OFFSET_W'(LIST_HDR_BYTES);
    else if (start_entries) entry_offset_r <= entry_offset_r + (OFFSET_W'(entry_beats) << BEAT_LSB);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      granted_r    <= 1'b0;
      req_valid_r  <= 1'b0;
    end else if (job_start) begin
      job_active_r <= 1'b1;
      granted_r    <= 1'b0;
      req_valid_r  <= 1'b1;
    end else begin
      if (grant) begin
        req_valid_r <= 1'b0;
        granted_r   <= 1'b1;
      end
      if (w_take && o_w_last) job_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      job_header_r <= !start_entries;
      job_len_r    <= start_entries ? AXI_LEN_W'(entry_beats - 1'b1) : AXI_LEN_W'(HDR_BEATS - 1);
      req_r.addr   <= start_entries ? region_base_r + ADDR_W'(entry_offset_r) : region_base_r;
      req_r.len    <= start_entries ? AXI_LEN_W'(entry_beats - 1'b1) : AXI_LEN_W'(HDR_BEATS - 1);
    end
  end

  assign o_wr_req_valid = req_valid_r && i_rst_n;
  assign o_wr_req = req_r;

  // W beats follow the grant; entry beats are already queued and header beats are registers
  assign o_w_valid = job_active_r && granted_r && i_rst_n;
  assign o_w_last = (w_beat_r == job_len_r);
  assign hdr_beat = hdr_words[WORDS_PER_BEAT*w_beat_r[1:0]+:WORDS_PER_BEAT];
  assign o_w_data = job_header_r ? hdr_beat : queue_rdata;
  assign w_take = o_w_valid && i_w_ready;
  assign queue_pop = w_take && !job_header_r;

  always_ff @(posedge i_clk) begin
    if (job_start) w_beat_r <= '0;
    else if (w_take) w_beat_r <= w_beat_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_pending_r <= '0;
    else b_pending_r <= b_pending_r + PENDING_W'(grant) - PENDING_W'(i_b_valid);
  end

  // Responses
  assign b_error = i_b_valid && (i_b_resp == AXI_RESP_SLVERR || i_b_resp == AXI_RESP_DECERR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_err_r <= 1'b0;
      axi_err_r   <= 1'b0;
    end else begin
      if (frame_take) frame_err_r <= 1'b0;
      else if (b_error) frame_err_r <= 1'b1;
      axi_err_r <= b_error;
    end
  end

  assign o_axi_err = axi_err_r && i_rst_n;
  assign o_axi_err_ctx = ctx_r;
  assign o_hdr_done = (state_r == S_DONE) && i_rst_n;
  assign o_hdr_done_ctx = ctx_r;
  assign o_busy = (state_r != S_IDLE) || (b_pending_r != '0);

  // Header contents, taken when the header job starts
  always_comb begin
    close_flags = i_ctx_flags[ctx_r];
    close_flags.valid = 1'b1;
    close_flags.axi_error = i_ctx_flags[ctx_r].axi_error || frame_err_r;
    close_flags.headers_only = i_ctx_flags[ctx_r].headers_only || headers_only_r;
    close_flags.overflow = i_ctx_flags[ctx_r].overflow || overflow_r;
  end

  always_ff @(posedge i_clk) begin
    if (start_open) begin
      hdr_flags_r   <= '0;
      hdr_written_r <= '0;
      hdr_found_r   <= '0;
    end else if (start_close) begin
      hdr_flags_r   <= close_flags;
      hdr_written_r <= 32'(kept_r);
      hdr_found_r   <= 32'(found_r);
    end
  end

  always_comb begin
    hdr_words    = '0;
    hdr_words[0] = LIST_HDR_MAGIC;
    hdr_words[1] = seq_r;
    hdr_words[2] = hdr_written_r;
    hdr_words[3] = hdr_flags_r;
    hdr_words[4] = 32'(det_cap_r);
    hdr_words[5] = 32'(flen_symbols(flen_r));
    hdr_words[6] = 32'(range_start_r);
    hdr_words[7] = 32'(ctx_r);
    hdr_words[8] = hdr_found_r;
    hdr_words[HDR_STAMP_WORD] = stamp_r[31:0];
    hdr_words[HDR_STAMP_WORD+1] = stamp_r[63:32];
  end

`ifndef SYNTHESIS
  // Client rules
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      {o_w_data, o_w_last}
  ));
  a_req_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid |-> {1'b0, o_wr_req.addr[11:0]} + {1'b0, o_wr_req.len, 4'h0} < 13'h1000);
  a_entry_beats_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_entries |-> entry_beats != '0 && entry_beats <= BURST_COUNT_W'(queue_count));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_pending_r != '0);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_pending_r != '1);

  // Detections and the conversion pipeline
  a_det_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_det_valid |-> det_window);
  a_done_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_det_done |-> det_window);
  a_float_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_out_valid == doppler_out_valid);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_out_valid |-> !queue_full);
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= FLIGHT_W'(FLOAT_STAGES));

  // Entries never pass the cap, and a frame past its cap is flagged
  a_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != S_IDLE |-> kept_r <= det_cap_r);
  a_cap_entries_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != S_IDLE |-> entry_offset_r <= OFFSET_W'(LIST_HDR_BYTES) +
      (OFFSET_W'(det_cap_r) << BEAT_LSB));
  a_overflow_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_close |-> close_flags.overflow || found_r <= FOUND_W'(det_cap_r));
  a_overflow_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_close |-> overflow_r == (found_r > FOUND_W'(det_cap_r)));
  a_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_close && !headers_only_r |-> entry_offset_r ==
      OFFSET_W'(LIST_HDR_BYTES) + (OFFSET_W'(kept_r) << BEAT_LSB));

  // Entries only between the two headers' responses
  a_entries_after_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_ENTRIES && $past(
      state_r
  ) == S_OPEN_WAIT |-> $past(
      b_pending_r
  ) == '0);
  a_close_after_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_close |-> b_pending_r == '0 && queue_empty && in_flight_r == '0);
`endif

endmodule
