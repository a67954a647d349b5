// Ingest and framer. The four receive streams pass a skew FIFO each and are
// joined beat by beat, then split into one sample per cycle for all four
// channels. The framer counts samples from the beat that channel 0 accepted
// at the marker, strips each cyclic prefix and writes the 1024 useful samples
// of a symbol into a free bank, or turns the symbol into a token when both
// banks are taken. Finished symbols and tokens are announced in order, and
// every abort is acknowledged after the last entry announced before it.
// Frame ends are reported when channel 0 accepts the beat that holds the
// last sample, and frame starts are decided at the beat that holds the first,
// so the enable, an abort, a commit and the context are judged by port cycles
// and not by where the frame boundary falls in the beat or how long the
// samples wait in the skew FIFOs. The framer then follows that decision.
module lh_ingest
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [ NUM_CH-1:0]       i_rx_tvalid,
    input  logic [ NUM_CH-1:0][63:0] i_rx_tdata,
    output logic [ NUM_CH-1:0]       o_rx_tready,
    input  logic                     i_tx_marker,
    input  logic [STAMP_W-1:0]       i_time,

    input logic                                         i_enable,
    input logic                                         i_abort,
    input logic     [MARKER_OFFSET_W-1:0]               i_marker_offset,
    input logic     [         CP_IDX_W:0]               i_cp_count,
    input logic     [ CP_TABLE_DEPTH-1:0][CP_LEN_W-1:0] i_cp_table,
    input lh_flen_e                                     i_next_flen,
    input logic                                         i_ctx_free,
    input logic     [          CTX_W-1:0]               i_ctx_next,

    output logic                   o_port_start,
    output logic                   o_port_cancel,
    output logic                   o_frame_start,
    output logic [    STAMP_W-1:0] o_frame_stamp,
    output logic                   o_frame_end,
    output logic [      CTX_W-1:0] o_frame_end_ctx,
    output logic                   o_frame_skipped,
    output logic [RUN_FRAME_W-1:0] o_skip_frame,
    output logic                   o_running,
    output logic                   o_busy,
    output logic                   o_abort_late,
    output logic                   o_sym_framed,
    output logic                   o_sym_skipped,
    output logic                   o_sym_dropped,
    output logic [      CTX_W-1:0] o_sym_dropped_ctx,

    output logic         o_sym_valid,
    input  logic         i_sym_ready,
    output lh_sym_info_t o_sym_info,
    output logic         o_abort_ack,

    input  logic                    i_sb_rd_en,
    input  logic                    i_sb_rd_bank,
    input  logic       [  CH_W-1:0] i_sb_rd_ch,
    input  logic       [BEAT_W-1:0] i_sb_rd_beat,
    output lh_sample_t [ LANES-1:0] o_sb_rd_data,
    input  logic                    i_bank_release,
    input  logic                    i_bank_release_id
);

  localparam int STREAM_W = 64;
  localparam int SKEW_DEPTH = 8;
  localparam int SKEW_COUNT_W = $clog2(SKEW_DEPTH + 1);
  localparam int MARK_W = 2;
  localparam int SHIFT_LAT = 5;
  localparam int NUM_BANKS = 2;

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_ARMED  = 2'd1,
    ST_OFFSET = 2'd2,
    ST_RUN    = 2'd3
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Marker capture
  // A marker is stamped onto the next beat that channel 0 accepts, together
  // with a generation bit, so that a stamp left in the FIFO by an earlier
  // abandoned arming is never mistaken for the current one.
  logic marker_take;
  logic marker_wait;
  logic marker_pending_r;
  logic generation_r;
  logic generation_nxt;
  logic ch0_accept;
  logic [MARK_W-1:0] mark_in;

  assign marker_take = i_tx_marker && (state_r == ST_IDLE) && i_enable && !i_abort;
  assign marker_wait = marker_take || marker_pending_r;
  assign generation_nxt = marker_take ? !generation_r : generation_r;
  assign ch0_accept = i_rx_tvalid[0] && o_rx_tready[0];
  assign mark_in = {ch0_accept && marker_wait, generation_nxt};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_pending_r <= 1'b0;
      generation_r     <= 1'b0;
    end else begin
      marker_pending_r <= marker_wait && !ch0_accept && (state_nxt == ST_ARMED);
      generation_r     <= generation_nxt;
    end
  end

  // Skew FIFOs
  logic [NUM_CH-1:0] skew_empty;
  logic [NUM_CH-1:0] skew_full;
  logic [NUM_CH-1:0][SKEW_COUNT_W-1:0] skew_count;
  logic [NUM_CH-1:0][STREAM_W-1:0] skew_data;
  logic [MARK_W-1:0] mark_out;
  logic join_pop;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_skew
    assign o_rx_tready[ch] = i_rst_n && !skew_full[ch];

    if (ch == 0) begin : g_marked
      lh_fifo #(
          .WIDTH(STREAM_W + MARK_W),
          .DEPTH(SKEW_DEPTH)
      ) u_fifo (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (i_rx_tvalid[ch] && o_rx_tready[ch]),
          .i_wdata({mark_in, i_rx_tdata[ch]}),
          .i_pop  (join_pop),
          .o_rdata({mark_out, skew_data[ch]}),
          .o_empty(skew_empty[ch]),
          .o_full (skew_full[ch]),
          .o_count(skew_count[ch])
      );
    end else begin : g_plain
      lh_fifo #(
          .WIDTH(STREAM_W),
          .DEPTH(SKEW_DEPTH)
      ) u_fifo (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (i_rx_tvalid[ch] && o_rx_tready[ch]),
          .i_wdata(i_rx_tdata[ch]),
          .i_pop  (join_pop),
          .o_rdata(skew_data[ch]),
          .o_empty(skew_empty[ch]),
          .o_full (skew_full[ch]),
          .o_count(skew_count[ch])
      );
    end
  end

  // Join and split
  logic beat_valid_r;
  logic beat_half_r;
  logic [MARK_W-1:0] beat_mark_r;
  logic [NUM_CH-1:0][STREAM_W-1:0] beat_r;
  logic sample_valid;
  logic sample_marked;
  lh_sample_t [NUM_CH-1:0] sample;

  assign join_pop = !(|skew_empty) && (!beat_valid_r || beat_half_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_half_r  <= 1'b0;
    end else if (join_pop) begin
      beat_valid_r <= 1'b1;
      beat_half_r  <= 1'b0;
    end else if (beat_valid_r) begin
      beat_valid_r <= !beat_half_r;
      beat_half_r  <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (join_pop) begin
      beat_r      <= skew_data;
      beat_mark_r <= mark_out;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      sample[ch] = beat_half_r ? beat_r[ch][STREAM_W-1:STREAM_W/2] : beat_r[ch][STREAM_W/2-1:0];
    end
  end

  assign sample_valid = beat_valid_r;
  assign sample_marked = beat_valid_r && !beat_half_r && beat_mark_r[1] &&
      (beat_mark_r[0] == generation_r);

  // Run settings
  logic [MARKER_OFFSET_W-1:0] run_offset_r;
  logic [CP_IDX_W:0] run_cp_count_r;
  logic [CP_TABLE_DEPTH-1:0][CP_LEN_W-1:0] run_cp_table_r;

  always_ff @(posedge i_clk) begin
    if (marker_take) begin
      run_offset_r   <= i_marker_offset;
      run_cp_count_r <= i_cp_count;
      run_cp_table_r <= i_cp_table;
    end
  end

  // Framer state
  logic [MARKER_OFFSET_W-1:0] offset_left_r;
  logic frame_open_r;
  logic frame_has_ctx_r;
  logic [CTX_W-1:0] frame_ctx_r;
  logic [RUN_FRAME_W-1:0] frame_num_r;
  logic [SYM_W-1:0] frame_last_sym_r;
  logic [SYM_W-1:0] sym_r;
  logic [CP_LEN_W-1:0] cp_left_r;
  logic [CP_IDX_W-1:0] cp_next_idx_r;
  logic [CP_LEN_W-1:0] cp_lookup_r;
  logic [BIN_W-1:0] useful_idx_r;
  logic sym_active_r;
  logic sym_has_bank_r;
  logic sym_bank_r;
  logic [NUM_BANKS-1:0] bank_busy_r;

  logic run_sample;
  logic take;
  logic frame_start;
  logic has_ctx;
  logic [SYM_W-1:0] last_sym;
  logic is_cp;
  logic is_useful;
  logic first_useful;
  logic last_useful;
  logic sym_is_last;
  logic frame_done;
  logic grab;
  logic grab_bank;
  logic cur_has_bank;
  logic cur_bank;
  logic abort_now;
  logic abort_hold;
  logic abort_queue;
  logic finish_r;
  logic end_sent_r;
  logic end_ahead;
  logic abort_frame;
  logic abort_partial;
  logic abort_in;
  logic abort_defer;
  logic abort_defer_r;
  logic abort_fire;
  logic defer_active;
  logic run_on;
  logic edge_sent_r;
  logic [CP_IDX_W:0] cp_idx_inc;
  logic [CP_IDX_W-1:0] cp_idx_wrap;

  // Abort against a reported frame end
  // Once the end of a frame has been reported, the rest of its samples are
  // already inside the block, so an abort lets them finish the frame and only
  // stops the next one from starting. Control has closed the frame by then
  // and will not flag it aborted.
  assign abort_now  = abort_in && !end_sent_r;
  assign abort_hold = abort_in && end_sent_r;

  // Abort after a frame start seen at the port
  // An abort that comes a cycle or more after the beat holding a frame's first
  // sample waits until the frame before has ended here, and then aborts the
  // new frame, open or not. Until then the framer runs on without the enable,
  // which control cleared with the abort. A frame that is not open yet takes
  // its context from control's start decision, so an abort still ends it when
  // its first sample never gets past the skew FIFOs.
  logic start_seen_r;
  logic start_old_r;

  assign abort_defer  = i_abort && start_old_r;
  assign abort_fire   = abort_defer_r && (!frame_open_r || !edge_sent_r);
  assign abort_in     = (i_abort && !abort_defer) || abort_fire;
  assign defer_active = abort_defer || abort_defer_r;

  // Samples that belong to the run
  always_comb begin
    run_sample = 1'b0;
    if (sample_valid && !abort_now) begin
      case (state_r)
        ST_ARMED:  run_sample = sample_marked && (run_offset_r == '0);
        ST_OFFSET: run_sample = (offset_left_r == '0);
        ST_RUN:    run_sample = 1'b1;
        default:   run_sample = 1'b0;
      endcase
    end
  end

  // Frame, symbol and prefix position
  // A frame starts here exactly when its start was seen at the port.
  assign run_on = i_enable || start_seen_r || defer_active;
  assign take = run_sample && (frame_open_r || start_seen_r);
  assign frame_start = take && !frame_open_r;
  assign has_ctx = frame_start ? i_ctx_free : frame_has_ctx_r;
  assign last_sym = frame_start ? SYM_W'(flen_symbols(i_next_flen) - 1) : frame_last_sym_r;
  assign is_cp = take && (cp_left_r != '0);
  assign is_useful = take && (cp_left_r == '0);
  assign first_useful = is_useful && (useful_idx_r == '0);
  assign last_useful = is_useful && (useful_idx_r == '1);
  assign sym_is_last = (sym_r == last_sym);
  assign frame_done = last_useful && sym_is_last;

  // Bank choice
  assign grab = first_useful && has_ctx && !(&bank_busy_r);
  assign grab_bank = bank_busy_r[0];
  assign cur_has_bank = first_useful ? grab : sym_has_bank_r;
  assign cur_bank = first_useful ? grab_bank : sym_bank_r;

  // Abort of a frame with a context
  assign abort_frame = abort_now && (frame_open_r ? frame_has_ctx_r : abort_fire && i_ctx_free);
  assign abort_partial = abort_frame && sym_active_r;
  assign abort_queue = abort_now || ((abort_hold || finish_r) && frame_done);

  assign cp_idx_inc = {1'b0, cp_next_idx_r} + 1'b1;
  assign cp_idx_wrap = (cp_idx_inc >= run_cp_count_r) ? '0 : cp_idx_inc[CP_IDX_W-1:0];

  always_comb begin
    state_nxt = state_r;
    if (abort_now) begin
      state_nxt = ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: if (marker_take) state_nxt = ST_ARMED;
        ST_ARMED: begin
          if (!run_on) state_nxt = ST_IDLE;
          else if (sample_marked) state_nxt = (run_offset_r == '0) ? ST_RUN : ST_OFFSET;
        end
        ST_OFFSET: begin
          if (!run_on) state_nxt = ST_IDLE;
          else if (sample_valid && offset_left_r == '0) state_nxt = ST_RUN;
        end
        default: begin
          if ((!run_on || abort_hold || finish_r) && (frame_done || !frame_open_r))
            state_nxt = ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      offset_left_r <= '0;
      frame_open_r <= 1'b0;
      frame_has_ctx_r <= 1'b0;
      frame_ctx_r <= '0;
      frame_num_r <= '0;
      frame_last_sym_r <= '0;
      sym_r <= '0;
      cp_left_r <= '0;
      cp_next_idx_r <= '0;
      useful_idx_r <= '0;
      sym_active_r <= 1'b0;
      sym_has_bank_r <= 1'b0;
      sym_bank_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      // Arming
      if (marker_take) begin
        frame_open_r <= 1'b0;
        frame_num_r <= '1;
        sym_r <= '0;
        cp_left_r <= i_cp_table[0];
        cp_next_idx_r <= (i_cp_count > (CP_IDX_W + 1)'(1)) ? CP_IDX_W'(1) : '0;
        useful_idx_r <= '0;
        sym_active_r <= 1'b0;
        sym_has_bank_r <= 1'b0;
      end

      // Offset count
      if (state_r == ST_ARMED && sample_marked) offset_left_r <= run_offset_r - 1'b1;
      else if (state_r == ST_OFFSET && sample_valid && offset_left_r != '0)
        offset_left_r <= offset_left_r - 1'b1;

      // Frame boundaries
      if (frame_start) begin
        frame_open_r <= 1'b1;
        frame_has_ctx_r <= i_ctx_free;
        frame_ctx_r <= i_ctx_next;
        frame_num_r <= frame_num_r + 1'b1;
        frame_last_sym_r <= last_sym;
      end else if (frame_done || abort_now) begin
        frame_open_r <= 1'b0;
      end

      // Prefix and useful samples
      if (is_cp) cp_left_r <= cp_left_r - 1'b1;
      if (is_useful) useful_idx_r <= useful_idx_r + 1'b1;

      if (first_useful) begin
        sym_active_r <= 1'b1;
        sym_has_bank_r <= grab;
        sym_bank_r <= grab_bank;
      end

      if (last_useful) begin
        sym_active_r <= 1'b0;
        sym_r <= frame_done ? '0 : sym_r + 1'b1;
        cp_left_r <= cp_lookup_r;
        cp_next_idx_r <= cp_idx_wrap;
      end

      if (abort_now) sym_active_r <= 1'b0;
    end
  end

  // Frame end seen at the port
  // The beat that channel 0 accepts now follows the samples still in its skew
  // FIFO and in the join register. In the useful part of the last symbol we
  // compare what is left of the frame with that backlog.
  localparam int LEFT_W = BIN_W + 2;

  logic [LEFT_W-1:0] frame_left;
  logic [LEFT_W-1:0] backlog;
  logic [LEFT_W-1:0] beyond;
  logic in_last_useful;

  assign frame_left = LEFT_W'(FFT_N) - LEFT_W'(useful_idx_r);
  assign backlog = LEFT_W'({skew_count[0], 1'b0}) + LEFT_W'(beat_valid_r) +
      LEFT_W'(beat_valid_r && !beat_half_r);
  assign beyond = frame_left - backlog;
  assign in_last_useful = (state_r == ST_RUN) && frame_open_r && frame_has_ctx_r &&
      (sym_r == frame_last_sym_r) && (cp_left_r == '0);
  assign end_ahead = ch0_accept && !i_abort && !end_sent_r && in_last_useful &&
      (beyond == LEFT_W'(1) || beyond == LEFT_W'(2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_sent_r <= 1'b0;
      finish_r   <= 1'b0;
    end else begin
      if (frame_done || abort_now) end_sent_r <= 1'b0;
      else if (end_ahead) end_sent_r <= 1'b1;

      if (frame_done || abort_now) finish_r <= 1'b0;
      else if (abort_hold) finish_r <= 1'b1;
    end
  end

  // Frame start seen at the port
  // The next frame starts in the beat of the last sample when that sample is
  // the earlier one, and in the next beat of channel 0 otherwise. The first
  // frame of a run starts in the beat that holds sample MARKER_OFFSET,
  // counted here from the marker beat in steps of two samples.
  logic edge_ahead;
  logic in_last_any;
  logic start_next_r;
  logic port_armed_r;
  logic [MARKER_OFFSET_W-1:0] port_left_r;
  logic [MARKER_OFFSET_W-1:0] port_offset;
  logic first_start;
  logic start_beat;
  logic start_seen_nxt;
  logic [STAMP_W-1:0] start_stamp_r;

  assign in_last_any = (state_r == ST_RUN) && frame_open_r && (sym_r == frame_last_sym_r) &&
      (cp_left_r == '0);
  assign edge_ahead = ch0_accept && !edge_sent_r && in_last_any &&
      (beyond == LEFT_W'(1) || beyond == LEFT_W'(2));
  assign port_offset = marker_take ? i_marker_offset : run_offset_r;
  assign first_start = ch0_accept && ((marker_wait && port_offset < MARKER_OFFSET_W'(2)) ||
                                      (port_armed_r && port_left_r < MARKER_OFFSET_W'(2)));
  assign start_beat = first_start || (edge_ahead && beyond == LEFT_W'(1)) ||
      (ch0_accept && start_next_r);

  always_comb begin
    start_seen_nxt = start_seen_r;
    if (start_beat && i_enable && !i_abort && !finish_r) start_seen_nxt = 1'b1;
    if (frame_start || abort_now || abort_hold || state_nxt == ST_IDLE) start_seen_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_sent_r   <= 1'b0;
      start_next_r  <= 1'b0;
      port_armed_r  <= 1'b0;
      port_left_r   <= '0;
      start_seen_r  <= 1'b0;
      start_old_r   <= 1'b0;
      abort_defer_r <= 1'b0;
    end else begin
      if (frame_done || abort_now) edge_sent_r <= 1'b0;
      else if (edge_ahead) edge_sent_r <= 1'b1;

      if (state_nxt == ST_IDLE || ch0_accept) start_next_r <= 1'b0;
      if (edge_ahead && beyond == LEFT_W'(2) && state_nxt != ST_IDLE) start_next_r <= 1'b1;

      if (state_nxt == ST_IDLE) begin
        port_armed_r <= 1'b0;
      end else if (ch0_accept && marker_wait) begin
        port_armed_r <= (port_offset >= MARKER_OFFSET_W'(2));
        port_left_r  <= port_offset - MARKER_OFFSET_W'(2);
      end else if (ch0_accept && port_armed_r) begin
        port_armed_r <= (port_left_r >= MARKER_OFFSET_W'(2));
        port_left_r  <= port_left_r - MARKER_OFFSET_W'(2);
      end

      start_seen_r  <= start_seen_nxt;
      start_old_r   <= start_seen_r && start_seen_nxt;
      abort_defer_r <= (abort_defer || abort_defer_r) && !abort_fire;
    end
  end

  assign o_abort_late = abort_fire;

  always_ff @(posedge i_clk) begin
    cp_lookup_r <= run_cp_table_r[cp_next_idx_r];
  end

  // The start seen at the port ends in the frame start or in a late abort of
  // the frame, or is cancelled by an abort in the next cycle
  assign o_port_start  = start_seen_nxt && !start_seen_r;
  assign o_port_cancel = start_seen_r && !start_seen_nxt && !frame_start && !abort_fire;

  always_ff @(posedge i_clk) begin
    if (o_port_start) start_stamp_r <= i_time;
  end

  // Bank ownership
  logic [NUM_BANKS-1:0] bank_busy_nxt;

  always_comb begin
    bank_busy_nxt = bank_busy_r;
    if (grab) bank_busy_nxt[grab_bank] = 1'b1;
    if (i_bank_release) bank_busy_nxt[i_bank_release_id] = 1'b0;
    if (abort_partial && sym_has_bank_r) bank_busy_nxt[sym_bank_r] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_busy_r <= '0;
    else bank_busy_r <= bank_busy_nxt;
  end

  // Drop accounting
  // We count a drop where it is decided and not when its token reaches the
  // corner turn, because tokens pass in symbol order and can wait there behind
  // symbols that wait for their references. A symbol that finds both banks
  // full is dropped at its first useful sample. An abort drops every bank
  // whose symbol the engine has not started to read. A bank given back without
  // a read held a symbol whose reference was lost, and is dropped on its
  // release unless an abort counted it already.
  localparam int PEND_W = 3;

  logic [NUM_BANKS-1:0][CTX_W-1:0] bank_ctx_r;
  logic [NUM_BANKS-1:0] bank_read_r;
  logic [NUM_BANKS-1:0] bank_counted_r;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_releasing;
  logic [NUM_BANKS-1:0] bank_drop;
  logic [CTX_W-1:0] cur_ctx;
  logic full_drop;
  logic abort_drop;
  logic [NUM_CTX-1:0][PEND_W-1:0] pend_r;
  logic [NUM_CTX-1:0][PEND_W-1:0] pend_inc;
  logic [NUM_CTX-1:0] emit_vec;

  assign cur_ctx = frame_start ? i_ctx_next : frame_ctx_r;
  assign full_drop = first_useful && has_ctx && !grab;
  assign abort_drop = i_abort || abort_fire;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_read[bank] = bank_read_r[bank] || (i_sb_rd_en && i_sb_rd_bank == 1'(bank));
      bank_releasing[bank] = i_bank_release && i_bank_release_id == 1'(bank);
      bank_drop[bank] = bank_busy_r[bank] && !bank_read[bank] && !bank_counted_r[bank] &&
          (bank_releasing[bank] || abort_drop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_read_r    <= '0;
      bank_counted_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!bank_busy_nxt[bank]) begin
          bank_read_r[bank]    <= 1'b0;
          bank_counted_r[bank] <= 1'b0;
        end else begin
          if (bank_read[bank]) bank_read_r[bank] <= 1'b1;
          if (bank_drop[bank]) bank_counted_r[bank] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grab) bank_ctx_r[grab_bank] <= cur_ctx;
  end

  // Drops wait per context and leave one a cycle, lowest context first
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pend_inc[c] = PEND_W'(full_drop && cur_ctx == CTX_W'(c));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        pend_inc[c] = pend_inc[c] + PEND_W'(bank_drop[bank] && bank_ctx_r[bank] == CTX_W'(c));
      end
    end
    o_sym_dropped = 1'b0;
    o_sym_dropped_ctx = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (pend_r[c] != '0) begin
        o_sym_dropped = 1'b1;
        o_sym_dropped_ctx = CTX_W'(c);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) emit_vec[c] = o_sym_dropped && o_sym_dropped_ctx == CTX_W'(c);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) pend_r[c] <= pend_r[c] + pend_inc[c] - PEND_W'(emit_vec[c]);
    end
  end

  // Events
  assign o_running = (state_r != ST_IDLE);
  assign o_frame_start = frame_start;
  assign o_frame_stamp = start_stamp_r;
  assign o_frame_skipped = frame_start && !i_ctx_free;
  assign o_skip_frame = frame_num_r + 1'b1;
  assign o_frame_end = end_ahead;
  assign o_frame_end_ctx = frame_ctx_r;
  assign o_sym_framed = first_useful && has_ctx;
  assign o_sym_skipped = first_useful && !has_ctx;

  // Banks and peaks
  logic shift_valid;
  logic [NUM_CH-1:0][SHIFT_W-1:0] shift;

  lh_ingest_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_en      (is_useful && has_ctx && cur_has_bank),
      .i_wr_bank    (cur_bank),
      .i_wr_addr    (useful_idx_r),
      .i_wr_data    (sample),
      .i_wr_first   (first_useful),
      .i_wr_last    (last_useful),
      .o_shift_valid(shift_valid),
      .o_shift      (shift),
      .i_rd_en      (i_sb_rd_en),
      .i_rd_bank    (i_sb_rd_bank),
      .i_rd_ch      (i_sb_rd_ch),
      .i_rd_beat    (i_sb_rd_beat),
      .o_rd_data    (o_sb_rd_data)
  );

  logic queue_busy;

  // Announcements
  // A dropped symbol is announced at its last sample, as a data symbol is,
  // so that an abort inside it still leaves the abort entry as the only
  // entry with last set.
  lh_ingest_queue #(
      .SHIFT_LAT(SHIFT_LAT)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_token      (last_useful && has_ctx && !cur_has_bank),
      .i_data       (last_useful && has_ctx && cur_has_bank),
      .i_abort      (abort_queue),
      .i_abort_frame(abort_frame),
      .i_partial    (abort_partial),
      .i_ctx        (frame_open_r ? frame_ctx_r : i_ctx_next),
      .i_frame      (frame_open_r ? frame_num_r : o_skip_frame),
      .i_sym        (sym_r),
      .i_last       (sym_is_last),
      .i_bank       (cur_bank),
      .i_shift_valid(shift_valid),
      .i_shift      (shift),
      .o_sym_valid  (o_sym_valid),
      .i_sym_ready  (i_sym_ready),
      .o_sym_info   (o_sym_info),
      .o_abort_ack  (o_abort_ack),
      .o_busy       (queue_busy)
  );

  assign o_busy = queue_busy || o_sym_dropped;

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] announced_r;
  logic announce_data;

  assign announce_data = o_sym_valid && i_sym_ready && !o_sym_info.tag.token;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r <= '0;
    end else begin
      if (announce_data) announced_r[o_sym_info.bank] <= 1'b1;
      if (i_bank_release) announced_r[i_bank_release_id] <= 1'b0;
    end
  end

  a_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_rx_tready == '0))
  else $error("lh_ingest: stream ready during reset");

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_skew_check
    a_skew_join :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) join_pop |-> (skew_count[ch] != '0))
    else $error("lh_ingest: join popped an empty skew FIFO");
  end

  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (is_useful && has_ctx && cur_has_bank) |-> (bank_busy_r[cur_bank] || grab))
  else $error("lh_ingest: write to a bank the framer does not own");

  a_write_unannounced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (is_useful && has_ctx && cur_has_bank) |-> !announced_r[cur_bank])
  else $error("lh_ingest: write to an announced bank");

  a_read_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sb_rd_en |-> announced_r[i_sb_rd_bank])
  else $error("lh_ingest: read of a bank that was not announced");

  a_release_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bank_release |-> announced_r[i_bank_release_id])
  else $error("lh_ingest: release of a bank that was not announced");

  a_announce_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      announce_data |-> (bank_busy_r[o_sym_info.bank] && !announced_r[o_sym_info.bank]))
  else $error("lh_ingest: announced a bank twice");

  // Drop accounting
  // The engine turns data symbols into tokens from an abort until its
  // acknowledgement, and we keep the same window here.
  logic abort_open_r;
  logic abort_token_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_open_r  <= 1'b0;
      abort_token_r <= 1'b0;
    end else begin
      abort_open_r  <= i_abort || (abort_open_r && !o_abort_ack);
      abort_token_r <= i_abort || abort_open_r;
    end
  end

  a_read_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_rd_en |-> !bank_counted_r[i_sb_rd_bank])
  else $error("lh_ingest: read of a bank whose symbol was counted as dropped");

  a_drop_bank_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_read_r | bank_counted_r) == ((bank_read_r | bank_counted_r) & bank_busy_r))
  else $error("lh_ingest: drop state of a free bank");

  a_drop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_read_r & bank_counted_r) == '0)
  else $error("lh_ingest: bank both read and counted as dropped");

  // A bank given back unread in an abort was found by the abort, so its drop
  // is counted already
  a_drop_at_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_release && !bank_read[i_bank_release_id] && abort_token_r) |->
      bank_counted_r[i_bank_release_id])
  else $error("lh_ingest: symbol dropped in an abort was not counted at the abort");

  // Two banks and at most one first useful sample in any few cycles bound
  // the drops in flight, so each is counted within four cycles
  logic [PEND_W+1:0] pend_total;

  always_comb begin
    pend_total = '0;
    for (int c = 0; c < NUM_CTX; c++) pend_total = pend_total + (PEND_W + 2)'(pend_r[c]);
  end

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_total <= (PEND_W + 2)'(4))
  else $error("lh_ingest: more than four drops waiting to be counted");

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_pend_check
    a_pend_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, pend_r[c]} + {1'b0, pend_inc[c]} <= (PEND_W + 1)'(2 ** PEND_W - 1))
    else $error("lh_ingest: pending drops of context %0d overflow", c);
  end

  a_framed_or_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sym_framed && o_sym_skipped));

  a_end_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (frame_done && has_ctx) |-> end_sent_r)
  else $error("lh_ingest: last sample of a frame before its end was reported");

  a_end_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_r |-> (end_sent_r && frame_open_r))
  else $error("lh_ingest: abort waits for a frame that is not open");

  a_cancel_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_port_cancel |-> $past(o_port_start))
  else $error("lh_ingest: frame start cancelled after its next cycle");

  a_defer_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_defer_r |-> (state_r != ST_IDLE))
  else $error("lh_ingest: abort waits for a frame start while idle");

  a_busy_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (last_useful && has_ctx) |=> (o_running || o_busy))
  else $error("lh_ingest: last symbol of a run not covered by the busy flag");

  a_run_frame_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_open_r |-> (state_r == ST_RUN))
  else $error("lh_ingest: frame open outside the run state");

  // Announcement order
  logic order_last_r;
  logic [RUN_FRAME_W-1:0] order_frame_r;
  logic [SYM_W-1:0] order_sym_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_last_r <= 1'b1;
    end else if (o_sym_valid && i_sym_ready) begin
      order_last_r  <= o_sym_info.tag.last;
      order_frame_r <= o_sym_info.tag.frame;
      order_sym_r   <= o_sym_info.tag.sym;
    end
  end

  a_order_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sym_valid && !order_last_r && !o_sym_info.tag.abort) |->
      (o_sym_info.tag.frame == order_frame_r && o_sym_info.tag.sym == order_sym_r + 1'b1))
  else $error("lh_ingest: announcement out of order");

  a_order_new_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sym_valid && order_last_r && !o_sym_info.tag.abort) |-> (o_sym_info.tag.sym == '0))
  else $error("lh_ingest: frame announced without its first symbol");

  a_order_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sym_valid && !order_last_r && o_sym_info.tag.abort) |-> (o_sym_info.tag.frame == order_frame_r))
  else $error("lh_ingest: abort entry for another frame");
`endif

endmodule
