// Scheduler testbench, lh_xform with models of the framer, divider and corner turn
module tb_xform;
  import lh_pkg::*;

  localparam int HALF_SCALE = 2 ** 16;
  localparam int SYMBOL_CLOCKS = 2740;
  localparam int LONG_SYMBOL_CLOCKS = 2900;
  localparam int CP_PERIOD = 56;
  localparam real ENABLED_MAX = 0.80;
  localparam int CREDIT_W = $clog2(STAGE_GROUPS + 1);

  // The FFT pass gives 61 to 67 dB on uniform blocks. The IFFT input is a
  // Gaussian spectrum whose peak (about 4.5 sigma) is normalised to half scale,
  // which leaves 53 to 59 dB, so the worst block is near 52 dB and we ask for 48.
  localparam real E2E_MIN_DB = 48.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #5 clk = !clk;

  // Scenario settings
  string scenario;
  int num_frames;
  int frame_len;
  int period_min;
  int period_max;
  int lost_percent;
  int blank_percent;
  int credit_delay_max;
  int divider_delay_max;
  int override_percent;
  bit full_rate;

  // DUT
  logic sym_valid;
  logic sym_ready;
  lh_sym_info_t sym_info;
  logic sb_rd_en;
  logic sb_rd_bank;
  logic [CH_W-1:0] sb_rd_ch;
  logic [BEAT_W-1:0] sb_rd_beat;
  lh_sample_t [LANES-1:0] sb_rd_data;
  logic bank_release;
  logic bank_release_id;
  logic need_valid;
  logic [RUN_FRAME_W-1:0] need_frame;
  logic [SYM_W-1:0] need_sym;
  logic ref_ready;
  logic ref_lost;
  logic ref_take;
  logic fb_rd_en;
  logic [CH_W-1:0] fb_rd_ch;
  logic [BEAT_W-1:0] fb_rd_beat;
  lh_cplx_t [LANES-1:0] fb_rd_data;
  logic [NUM_CH-1:0] fb_full;
  logic [NUM_CH-1:0][SHIFT_W-1:0] fb_shift;
  logic signed [NUM_CH-1:0][EXP_W-1:0] fb_exp;
  logic [NUM_CH-1:0] fb_blank;
  logic fb_release;
  logic [CH_W-1:0] fb_release_ch;
  logic eng_valid;
  logic eng_first;
  logic eng_last;
  logic [BEAT_W-1:0] eng_row;
  lh_blk_tag_t eng_tag;
  lh_cplx_t [LANES-1:0] eng_data;
  logic tok_valid;
  lh_sym_tag_t tok_tag;
  logic stage_credit;
  logic gate_req;
  logic gate_en;
  logic override;
  logic busy;
  logic abort;
  logic abort_ack;

  assign gate_en = gate_req || override;

  lh_xform u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_test_en        (1'b0),
      .i_abort          (abort),
      .i_abort_ack      (abort_ack),
      .i_sym_valid      (sym_valid),
      .o_sym_ready      (sym_ready),
      .i_sym_info       (sym_info),
      .o_sb_rd_en       (sb_rd_en),
      .o_sb_rd_bank     (sb_rd_bank),
      .o_sb_rd_ch       (sb_rd_ch),
      .o_sb_rd_beat     (sb_rd_beat),
      .i_sb_rd_data     (sb_rd_data),
      .o_bank_release   (bank_release),
      .o_bank_release_id(bank_release_id),
      .o_need_valid     (need_valid),
      .o_need_frame     (need_frame),
      .o_need_sym       (need_sym),
      .i_ref_ready      (ref_ready),
      .i_ref_lost       (ref_lost),
      .o_ref_take       (ref_take),
      .o_fb_rd_en       (fb_rd_en),
      .o_fb_rd_ch       (fb_rd_ch),
      .o_fb_rd_beat     (fb_rd_beat),
      .i_fb_rd_data     (fb_rd_data),
      .i_fb_full        (fb_full),
      .i_fb_shift       (fb_shift),
      .i_fb_exp         (fb_exp),
      .i_fb_blank       (fb_blank),
      .o_fb_release     (fb_release),
      .o_fb_release_ch  (fb_release_ch),
      .o_eng_valid      (eng_valid),
      .o_eng_first      (eng_first),
      .o_eng_last       (eng_last),
      .o_eng_row        (eng_row),
      .o_eng_tag        (eng_tag),
      .o_eng_data       (eng_data),
      .o_tok_valid      (tok_valid),
      .o_tok_tag        (tok_tag),
      .i_stage_credit   (stage_credit),
      .o_gate_req       (gate_req),
      .i_gate_en        (gate_en),
      .o_busy           (busy)
  );

  // Symbols as the framer saw them
  class symbol_c;
    lh_sym_tag_t tag;
    bit has_data;
    bit bank;
    bit lost;
    bit blank;
    bit taken;
    bit expect_drop;
    int xi[NUM_CH][FFT_N];
    int xq[NUM_CH][FFT_N];
    logic [NUM_CH-1:0][SHIFT_W-1:0] shift;
  endclass

  int measured_cycles = 0;
  int enabled_cycles = 0;
  bit measuring = 1'b0;

  // The framer's offers in order, each an entry or an abort acknowledgement
  typedef struct {
    bit ack;
    lh_sym_info_t info;
  } offer_t;

  symbol_c by_key[int];
  symbol_c announced[$];
  offer_t offers[$];
  int acks_queued = 0;
  int symbol_count = 0;
  int tokens_forced = 0;

  function automatic int key(int frame, int sym);
    return frame * 1024 + sym;
  endfunction

  // Framer model with two banks shared by the four channels
  int sb_i[2][NUM_CH][FFT_N];
  int sb_q[2][NUM_CH][FFT_N];
  bit bank_busy[2];

  function automatic int entry_shift(int peak, int limit);
    int shift = 0;
    if (peak == 0) return 0;
    while ((peak << (shift + 1)) <= limit) shift++;
    return shift;
  endfunction

  function automatic symbol_c frame_symbol(int frame, int sym, bit last, bit force_token,
                                           bit force_lost);
    symbol_c symbol = new();
    symbol.tag = '0;
    symbol.tag.ctx = CTX_W'(frame % NUM_CTX);
    symbol.tag.frame = RUN_FRAME_W'(frame);
    symbol.tag.sym = SYM_W'(sym);
    symbol.tag.last = last;
    symbol.taken = 1'b0;
    symbol.expect_drop = 1'b0;
    symbol.lost = force_lost || ($urandom_range(1, 100) <= lost_percent);
    symbol.blank = ($urandom_range(1, 100) <= blank_percent);
    if (force_token || (bank_busy[0] && bank_busy[1])) begin
      symbol.tag.token = 1'b1;
      symbol.has_data  = 1'b0;
      tokens_forced++;
    end else begin
      symbol.has_data = 1'b1;
      symbol.bank = bank_busy[0] ? 1'b1 : 1'b0;
      bank_busy[symbol.bank] = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int amplitude = (ch == 0) ? 32767 : $urandom_range(8, 32767);
        int peak = 0;
        for (int n = 0; n < FFT_N; n++) begin
          symbol.xi[ch][n] = int'($urandom_range(0, 2 * amplitude)) - amplitude;
          symbol.xq[ch][n] = int'($urandom_range(0, 2 * amplitude)) - amplitude;
          // Clipped corners now and then on the full-scale channel
          if (ch == 0 && $urandom_range(0, 63) == 0) begin
            symbol.xi[ch][n] = $urandom_range(0, 1) ? 32767 : -32768;
            symbol.xq[ch][n] = $urandom_range(0, 1) ? 32767 : -32768;
          end
          if ((symbol.xi[ch][n] < 0 ? -symbol.xi[ch][n] : symbol.xi[ch][n]) > peak)
            peak = symbol.xi[ch][n] < 0 ? -symbol.xi[ch][n] : symbol.xi[ch][n];
          if ((symbol.xq[ch][n] < 0 ? -symbol.xq[ch][n] : symbol.xq[ch][n]) > peak)
            peak = symbol.xq[ch][n] < 0 ? -symbol.xq[ch][n] : symbol.xq[ch][n];
          sb_i[symbol.bank][ch][n] = symbol.xi[ch][n];
          sb_q[symbol.bank][ch][n] = symbol.xq[ch][n];
        end
        symbol.shift[ch] = SHIFT_W'(entry_shift(peak, HALF_SCALE));
      end
    end
    symbol_count++;
    return symbol;
  endfunction

  // Between an abort and its acknowledgement the framer may still announce
  // entries it finished before the abort. Their symbols must be dropped.
  bit ack_to_offer = 1'b0;

  function automatic void announce(symbol_c symbol);
    offer_t offer;
    offer.ack = 1'b0;
    offer.info.tag = symbol.tag;
    offer.info.bank = symbol.bank;
    offer.info.shift = symbol.shift;
    if (ack_to_offer && symbol.has_data) symbol.expect_drop = 1'b1;
    by_key[key(symbol.tag.frame, symbol.tag.sym)] = symbol;
    announced.push_back(symbol);
    offers.push_back(offer);
    measuring = 1'b1;
  endfunction

  function automatic void acknowledge();
    offer_t offer;
    offer.ack  = 1'b1;
    offer.info = '0;
    offers.push_back(offer);
    acks_queued++;
    ack_to_offer = 1'b0;
  endfunction

  // Offers are held until taken. An acknowledgement takes the place of an
  // entry in a cycle where the scheduler is ready.
  always @(negedge clk) begin
    sym_valid <= (offers.size() != 0) && !offers[0].ack && rst_n;
    abort_ack <= (offers.size() != 0) && offers[0].ack && rst_n && sym_ready;
    if (offers.size() != 0) sym_info <= offers[0].info;
  end

  // An abort drops every symbol not yet transformed, and a newer abort makes
  // an acknowledgement still queued for an older one void
  int drops_expected = 0;

  always @(posedge clk) begin
    if (rst_n && sym_valid && sym_ready) void'(offers.pop_front());
    if (rst_n && abort_ack) begin
      void'(offers.pop_front());
      acks_queued--;
    end
    if (rst_n && abort) begin
      foreach (announced[index]) begin
        if (announced[index].has_data && !announced[index].taken
            && !announced[index].expect_drop) begin
          announced[index].expect_drop = 1'b1;
        end
      end
      for (int index = offers.size() - 1; index >= 0; index--) begin
        if (offers[index].ack) begin
          offers.delete(index);
          acks_queued--;
        end
      end
      ack_to_offer = 1'b1;
    end
    if (rst_n && ref_take) begin
      int k;
      k = key(need_frame, need_sym);
      if (by_key.exists(k)) begin
        by_key[k].taken = 1'b1;
        if (by_key[k].expect_drop) begin
          $error("frame %0d sym %0d transformed after an abort dropped it", need_frame, need_sym);
          errors++;
        end
      end
    end
  end

  // Symbol bank reads and releases, with the released bank scribbled over
  lh_sample_t [LANES-1:0] sb_pipe[SB_RD_LAT];

  always @(posedge clk) begin
    lh_sample_t [LANES-1:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      int n;
      n = int'(sb_rd_beat) + BEATS_PER_BLOCK * lane;
      word[lane].i = SAMPLE_W'(sb_i[sb_rd_bank][sb_rd_ch][n]);
      word[lane].q = SAMPLE_W'(sb_q[sb_rd_bank][sb_rd_ch][n]);
    end
    if (!sb_rd_en) word = 'x;
    sb_pipe[0] <= word;
    for (int stage = 1; stage < SB_RD_LAT; stage++) sb_pipe[stage] <= sb_pipe[stage-1];
    if (rst_n && bank_release) begin
      if (!bank_busy[bank_release_id]) begin
        $error("bank %0d released while free", bank_release_id);
        errors++;
      end
      bank_busy[bank_release_id] = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int n = 0; n < FFT_N; n++) begin
        sb_i[bank_release_id][ch][n] = $urandom_range(0, 1) ? 32767 : -32768;
        sb_q[bank_release_id][ch][n] = $urandom_range(0, 1) ? 32767 : -32768;
      end
    end
  end

  assign sb_rd_data = sb_pipe[SB_RD_LAT-1];

  // Divider model for references and the frequency buffer. FFT
  // blocks belong to the symbol of the last reference taken.
  int taken_frame = 0;
  int ref_delay = -1;
  bit ref_answered = 1'b0;
  int need_key = -1;
  int takes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_ready <= 1'b0;
      ref_lost  <= 1'b0;
      ref_delay = -1;
      need_key  = -1;
    end else begin
      ref_lost <= 1'b0;
      if (ref_take) begin
        if (!ref_ready) begin
          $error("reference taken before it was ready");
          errors++;
        end
        takes++;
        ref_ready <= 1'b0;
        need_key = -1;
      end else if (need_valid) begin
        int k;
        k = key(need_frame, need_sym);
        if (k != need_key) begin
          need_key  = k;
          ref_delay = $urandom_range(0, 40);
          ref_ready <= 1'b0;
          if (!by_key.exists(k) || !by_key[k].has_data) begin
            $error("reference asked for a symbol without data (frame %0d sym %0d)", need_frame,
                   need_sym);
            errors++;
          end
        end else if (ref_delay > 0) begin
          ref_delay--;
        end else if (ref_delay == 0) begin
          ref_delay = -1;
          if (by_key[k].lost) ref_lost <= 1'b1;
          else ref_ready <= 1'b1;
        end
      end else begin
        ref_ready <= 1'b0;
        need_key = -1;
      end
    end
  end

  int fb_i[NUM_CH][FFT_N];
  int fb_q[NUM_CH][FFT_N];
  int fb_next_i[NUM_CH][FFT_N];
  int fb_next_q[NUM_CH][FFT_N];
  int fb_ready_at[NUM_CH];
  int fb_pending_shift[NUM_CH];
  int fb_pending_exp[NUM_CH];
  bit fb_pending_blank[NUM_CH];
  bit fb_pending[NUM_CH];
  int cycle = 0;
  int fft_beats = 0;
  int fft_blocks = 0;
  int expect_fft_ch = 0;
  int fft_key = -1;

  function automatic int round_half(int value);
    // Halve, round to nearest even
    int floor_half = value >>> 1;
    if ((value & 1) && (floor_half & 1)) return floor_half + 1;
    return floor_half;
  endfunction

  task automatic divider_block(lh_blk_tag_t tag);
    int ch = tag.ch;
    int peak;
    int exponent = tag.exp;
    symbol_c symbol;
    symbol = by_key[key(taken_frame, tag.sym)];
    if (symbol.blank) begin
      for (int n = 0; n < FFT_N; n++) begin
        fb_next_i[ch][n] = 0;
        fb_next_q[ch][n] = 0;
      end
    end
    forever begin
      peak = 0;
      for (int n = 0; n < FFT_N; n++) begin
        if ((fb_next_i[ch][n] < 0 ? -fb_next_i[ch][n] : fb_next_i[ch][n]) > peak)
          peak = fb_next_i[ch][n] < 0 ? -fb_next_i[ch][n] : fb_next_i[ch][n];
        if ((fb_next_q[ch][n] < 0 ? -fb_next_q[ch][n] : fb_next_q[ch][n]) > peak)
          peak = fb_next_q[ch][n] < 0 ? -fb_next_q[ch][n] : fb_next_q[ch][n];
      end
      if (peak <= HALF_SCALE) break;
      for (int n = 0; n < FFT_N; n++) begin
        fb_next_i[ch][n] = round_half(fb_next_i[ch][n]);
        fb_next_q[ch][n] = round_half(fb_next_q[ch][n]);
      end
      exponent++;
    end
    fb_pending_shift[ch] = entry_shift(peak, HALF_SCALE);
    fb_pending_exp[ch] = exponent;
    fb_pending_blank[ch] = symbol.blank;
    fb_pending[ch] = 1'b1;
    fb_ready_at[ch] = cycle + $urandom_range(2, divider_delay_max);
  endtask

  always @(posedge clk) begin
    if (rst_n && ref_take) taken_frame = need_frame;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      fb_full <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) fb_pending[ch] = 1'b0;
      fft_beats = 0;
      expect_fft_ch = 0;
    end else begin
      if (eng_valid && !eng_tag.inverse) begin
        if (eng_first != (fft_beats == 0) || eng_last != (fft_beats == BEATS_PER_BLOCK - 1)) begin
          $error("FFT output first/last flags out of place");
          errors++;
        end
        if (fft_beats == 0) begin
          if (int'(eng_tag.ch) != expect_fft_ch) begin
            $error("FFT block of channel %0d where channel %0d was due", eng_tag.ch, expect_fft_ch);
            errors++;
          end
          if (fb_full[eng_tag.ch] || fb_pending[eng_tag.ch]) begin
            $error("FFT block for channel %0d while its frequency buffer is full", eng_tag.ch);
            errors++;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          fb_next_i[eng_tag.ch][LANES*eng_row+lane] = eng_data[lane].i;
          fb_next_q[eng_tag.ch][LANES*eng_row+lane] = eng_data[lane].q;
        end
        fft_beats++;
        if (fft_beats == BEATS_PER_BLOCK) begin
          fft_beats = 0;
          fft_blocks++;
          expect_fft_ch = (expect_fft_ch + 1) % NUM_CH;
          divider_block(eng_tag);
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (fb_pending[ch] && cycle >= fb_ready_at[ch]) begin
          fb_pending[ch] = 1'b0;
          for (int n = 0; n < FFT_N; n++) begin
            fb_i[ch][n] = fb_next_i[ch][n];
            fb_q[ch][n] = fb_next_q[ch][n];
          end
          fb_full[ch]  <= 1'b1;
          fb_shift[ch] <= SHIFT_W'(fb_pending_shift[ch]);
          fb_exp[ch]   <= EXP_W'(fb_pending_exp[ch]);
          fb_blank[ch] <= fb_pending_blank[ch];
        end
      end
      if (fb_release) begin
        if (!fb_full[fb_release_ch]) begin
          $error("frequency buffer channel %0d released while empty", fb_release_ch);
          errors++;
        end
        fb_full[fb_release_ch]  <= 1'b0;
        fb_shift[fb_release_ch] <= 'x;
        fb_exp[fb_release_ch]   <= 'x;
        for (int n = 0; n < FFT_N; n++) begin
          fb_i[fb_release_ch][n] = 131071;
          fb_q[fb_release_ch][n] = -131072;
        end
      end
      if (fb_rd_en && !fb_full[fb_rd_ch]) begin
        $error("frequency buffer channel %0d read while empty", fb_rd_ch);
        errors++;
      end
    end
  end

  lh_cplx_t [LANES-1:0] fb_pipe[FB_RD_LAT];

  always @(posedge clk) begin
    lh_cplx_t [LANES-1:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      int n;
      n = int'(fb_rd_beat) + BEATS_PER_BLOCK * lane;
      word[lane].i = DATA_W'(fb_i[fb_rd_ch][n]);
      word[lane].q = DATA_W'(fb_q[fb_rd_ch][n]);
    end
    if (!fb_rd_en) word = 'x;
    fb_pipe[0] <= word;
    for (int stage = 1; stage < FB_RD_LAT; stage++) fb_pipe[stage] <= fb_pipe[stage-1];
  end

  assign fb_rd_data = fb_pipe[FB_RD_LAT-1];

  // Corner-turn model checking order, staging groups and data
  int ct_beats = 0;
  int ct_ch = 0;
  int got_i[FFT_N];
  int got_q[FFT_N];
  int blocks_checked = 0;
  int tokens_seen = 0;
  int converted = 0;
  int aborts_passed = 0;
  int frame_converted[int];
  int frame_processed[int];
  int symbols_done = 0;
  int open_groups = 0;
  int group_members = 0;
  int credit_due[$];
  real worst_e2e = 1000.0;
  int last_progress = 0;
  symbol_c ct_symbol;

  function automatic symbol_c next_announced();
    if (announced.size() == 0) begin
      $error("corner turn got an entry that was never announced");
      errors++;
      return null;
    end
    return announced.pop_front();
  endfunction

  // One symbol finished at the corner turn, as data or token
  function automatic void symbol_finished(lh_sym_tag_t tag);
    symbols_done++;
    last_progress = cycle;
    if (tag.abort) begin
      if (group_members != 0) begin
        open_groups--;
        credit_due.push_back(cycle + $urandom_range(1, credit_delay_max));
      end
      group_members = 0;
      return;
    end
    group_members++;
    if (group_members == GROUP_SYMS || tag.last) begin
      group_members = 0;
      open_groups--;
      credit_due.push_back(cycle + $urandom_range(1, credit_delay_max));
    end
  endfunction

  function automatic void symbol_starts(lh_sym_tag_t tag);
    if (tag.abort) return;
    if (int'(tag.sym) % GROUP_SYMS == 0) begin
      if (group_members != 0) begin
        $error("group opened at symbol %0d before the last one closed", tag.sym);
        errors++;
      end
      open_groups++;
      if (open_groups > STAGE_GROUPS) begin
        $error("symbol %0d needs a third staging group", tag.sym);
        errors++;
      end
    end
  endfunction

  function automatic void check_ifft_block(lh_blk_tag_t tag);
    real signal = 0.0;
    real noise = 0.0;
    real scale = 2.0 ** tag.exp;
    real e2e;
    if (tag.blank != ct_symbol.blank) begin
      $error("sym %0d ch %0d: blank %0d expected %0d", tag.sym, tag.ch, tag.blank, ct_symbol.blank);
      errors++;
    end
    for (int n = 0; n < FFT_N; n++) begin
      real want_i = ct_symbol.blank ? 0.0 : 1024.0 * ct_symbol.xi[tag.ch][n];
      real want_q = ct_symbol.blank ? 0.0 : 1024.0 * ct_symbol.xq[tag.ch][n];
      signal += want_i ** 2 + want_q ** 2;
      noise += (got_i[n] * scale - want_i) ** 2 + (got_q[n] * scale - want_q) ** 2;
    end
    if (ct_symbol.blank) begin
      if (noise != 0.0) begin
        $error("sym %0d ch %0d: blank symbol not zero", tag.sym, tag.ch);
        errors++;
      end
    end else begin
      e2e = (noise == 0.0) ? 200.0 : 10.0 * $log10(signal / noise);
      if (e2e < worst_e2e) worst_e2e = e2e;
      if (e2e < E2E_MIN_DB) begin
        $error("sym %0d ch %0d: end-to-end SNR %.1f dB below %.1f", tag.sym, tag.ch, e2e,
               E2E_MIN_DB);
        errors++;
      end
    end
    blocks_checked++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ct_beats = 0;
      ct_ch = 0;
      stage_credit <= 1'b0;
    end else begin
      stage_credit <= 1'b0;
      if (credit_due.size() != 0 && cycle >= credit_due[0]) begin
        void'(credit_due.pop_front());
        stage_credit <= 1'b1;
      end
      if (tok_valid) begin
        symbol_c symbol;
        if (ct_beats != 0 || ct_ch != 0) begin
          $error("token for sym %0d inside the blocks of another symbol", tok_tag.sym);
          errors++;
        end
        symbol = next_announced();
        if (symbol != null) begin
          if (tok_tag.frame != symbol.tag.frame || tok_tag.sym != symbol.tag.sym
              || tok_tag.abort != symbol.tag.abort || tok_tag.last != symbol.tag.last
              || tok_tag.ctx != symbol.tag.ctx || !tok_tag.token && !tok_tag.abort) begin
            $error("token %p where frame %0d sym %0d was due", tok_tag, symbol.tag.frame,
                   symbol.tag.sym);
            errors++;
          end
          if (symbol.expect_drop) begin
            converted++;
            frame_converted[int'(symbol.tag.frame)]++;
          end else if (symbol.has_data && !symbol.lost) begin
            $error("frame %0d sym %0d became a token", symbol.tag.frame, symbol.tag.sym);
            errors++;
          end
          if (tok_tag.abort) aborts_passed++;
        end
        tokens_seen++;
        symbol_starts(tok_tag);
        symbol_finished(tok_tag);
      end
      if (eng_valid && eng_tag.inverse) begin
        if (eng_first != (ct_beats == 0) || eng_last != (ct_beats == BEATS_PER_BLOCK - 1)) begin
          $error("IFFT output first/last flags out of place");
          errors++;
        end
        if (ct_beats == 0 && ct_ch == 0) begin
          ct_symbol = next_announced();
          if (ct_symbol != null) begin
            if (!ct_symbol.has_data || ct_symbol.lost) begin
              $error("IFFT blocks for frame %0d sym %0d, which has no data", ct_symbol.tag.frame,
                     ct_symbol.tag.sym);
              errors++;
            end
            if (ct_symbol.expect_drop) begin
              $error("IFFT blocks for frame %0d sym %0d, which an abort dropped",
                     ct_symbol.tag.frame, ct_symbol.tag.sym);
              errors++;
            end
            symbol_starts(ct_symbol.tag);
          end
        end
        if (ct_beats == 0 && ct_symbol != null) begin
          if (int'(eng_tag.ch) != ct_ch || eng_tag.sym != ct_symbol.tag.sym
              || eng_tag.ctx != ct_symbol.tag.ctx || eng_tag.last != ct_symbol.tag.last) begin
            $error("IFFT block %p where sym %0d ch %0d was due", eng_tag, ct_symbol.tag.sym, ct_ch);
            errors++;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          got_i[LANES*eng_row+lane] = eng_data[lane].i;
          got_q[LANES*eng_row+lane] = eng_data[lane].q;
        end
        ct_beats++;
        if (ct_beats == BEATS_PER_BLOCK) begin
          ct_beats = 0;
          if (ct_symbol != null) check_ifft_block(eng_tag);
          ct_ch++;
          if (ct_ch == NUM_CH) begin
            ct_ch = 0;
            if (ct_symbol != null) begin
              symbol_finished(ct_symbol.tag);
              frame_processed[int'(ct_symbol.tag.frame)]++;
            end
          end
        end
      end
    end
  end

  // Blocks enter the engine as FFT 0 to 3, then IFFT 0 to 3 of the same symbol
  int order_step = 0;
  int order_sym = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_step = 0;
    end else if (u_dut.feed_valid && u_dut.feed_first) begin
      lh_blk_tag_t tag;
      tag = u_dut.feed_tag;
      if (order_step == 0) order_sym = tag.sym;
      if (int'(tag.inverse) != order_step / NUM_CH || int'(tag.ch) != order_step % NUM_CH
          || int'(tag.sym) != order_sym) begin
        $error("engine input: sym %0d %s ch %0d at step %0d of sym %0d", tag.sym,
               tag.inverse ? "IFFT" : "FFT", tag.ch, order_step, order_sym);
        errors++;
      end
      order_step = (order_step + 1) % (2 * NUM_CH);
    end
  end


  always @(posedge clk) begin
    if (rst_n && measuring) begin
      measured_cycles++;
      if (gate_en) enabled_cycles++;
    end
  end

  // Flushes while the IFFT waits for a staging credit
  int credit_stall_flushes = 0;

  always @(posedge clk) begin
    if (rst_n && gate_en && !u_dut.feed_valid && u_dut.u_sched.credits_r == '0
        && u_dut.u_sched.group_first && u_dut.u_sched.o_fb_rd_en == 1'b0
        && u_dut.u_sched.flush_wanted)
      credit_stall_flushes++;
  end

  // Debug override of the gate, random per scenario
  always @(negedge clk) override <= rst_n && ($urandom_range(1, 100) <= override_percent);

  // Frames
  int global_symbol = 0;

  task automatic wait_symbol_time();
    int clocks;
    if (full_rate) clocks = (global_symbol % CP_PERIOD == 0) ? LONG_SYMBOL_CLOCKS : SYMBOL_CLOCKS;
    else clocks = $urandom_range(period_min, period_max);
    repeat (clocks) @(posedge clk);
    global_symbol++;
  endtask

  // How a frame ends. The abort cases model what the framer offers: an abort
  // entry for an open frame, entries it finished before the abort, and then
  // the acknowledgement.
  typedef enum {
    END_NORMAL,
    END_MID_FRAME,
    END_TOKEN_RUN,
    END_IDLE,
    END_FRAME_START
  } frame_end_e;

  localparam int ABORT_SYM = 20;
  localparam int TOKEN_RUN = 4;
  localparam int ABORT_PLAN_LEN = 8;

  // Every abort case is followed by a clean frame
  frame_end_e abort_plan[ABORT_PLAN_LEN] = '{
      END_MID_FRAME,
      END_NORMAL,
      END_TOKEN_RUN,
      END_NORMAL,
      END_IDLE,
      END_NORMAL,
      END_FRAME_START,
      END_NORMAL
  };

  task automatic pulse_abort();
    @(negedge clk);
    abort <= 1'b1;
    @(negedge clk);
    abort <= 1'b0;
  endtask

  task automatic run_frame(int frame, frame_end_e how);
    for (int sym = 0; sym < frame_len; sym++) begin
      bit force_token;
      bit force_lost;
      force_token = 1'b0;
      force_lost  = 1'b0;
      if (scenario == "drop" && sym >= 8 && sym <= 12) force_token = 1'b1;
      if (scenario == "drop" && sym >= 13 && sym <= 16) force_lost = 1'b1;
      if (how == END_TOKEN_RUN && sym >= ABORT_SYM - TOKEN_RUN) force_token = 1'b1;
      wait_symbol_time();
      if ((how == END_MID_FRAME || how == END_TOKEN_RUN) && sym == ABORT_SYM) begin
        symbol_c entry;
        // The framer cuts the current symbol short and ends the frame
        pulse_abort();
        entry = frame_symbol(frame, sym, 1'b1, 1'b1, 1'b0);
        entry.tag.abort = 1'b1;
        announce(entry);
        acknowledge();
        return;
      end
      // At a frame boundary the last symbol is still on its way to the
      // scheduler when the abort arrives
      if (how == END_FRAME_START && sym == frame_len - 1) pulse_abort();
      announce(frame_symbol(frame, sym, sym == frame_len - 1, force_token, force_lost));
    end
    if (how == END_FRAME_START) acknowledge();
    if (how == END_IDLE) begin
      // A second abort can void the first acknowledgement if it is still queued
      repeat ($urandom_range(1, 20)) @(posedge clk);
      pulse_abort();
      acknowledge();
      pulse_abort();
      acknowledge();
    end
  endtask

  task automatic drain();
    int start = cycle;
    while ((announced.size() != 0 || busy || offers.size() != 0) && (cycle - start < 400000))
      @(posedge clk);
    if (announced.size() != 0 || busy) begin
      $error("%0d symbols never reached the corner turn", announced.size());
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  // Everything outside the block is reset with it
  task automatic reset_models();
    offers.delete();
    acks_queued  = 0;
    ack_to_offer = 1'b0;
    announced.delete();
    credit_due.delete();
    bank_busy[0] = 1'b0;
    bank_busy[1] = 1'b0;
    open_groups = 0;
    group_members = 0;
    symbol_count = 0;
    symbols_done = 0;
    takes = 0;
    fft_blocks = 0;
    sym_valid <= 1'b0;
    abort <= 1'b0;
  endtask

  // o_busy against the symbols the model holds. A symbol is in flight from its
  // acceptance until its token or last IFFT block reaches the corner turn, and
  // it leaves the announced queue at its first IFFT beat already. How soon
  // o_busy falls after the last beat is not specified, so we ask for it to be
  // low only after BUSY_SETTLE quiet cycles.
  localparam int BUSY_SETTLE = 8;
  int idle_cycles = 0;
  int busy_checked = 0;
  int idle_checked = 0;
  int busy_errors = 0;

  always @(negedge clk) begin
    int in_flight;
    in_flight = announced.size() - (offers.size() - acks_queued)
        + ((ct_beats != 0 || ct_ch != 0) ? 1 : 0);
    if (!rst_n || in_flight != 0 || offers.size() != 0) idle_cycles = 0;
    else if (idle_cycles < BUSY_SETTLE) idle_cycles++;
    if (rst_n && in_flight != 0) begin
      busy_checked++;
      if (!busy) begin
        if (busy_errors < 5) $error("o_busy low with %0d symbols in flight", in_flight);
        busy_errors++;
        errors++;
      end
    end
    if (idle_cycles == BUSY_SETTLE) begin
      idle_checked++;
      if (busy) begin
        if (busy_errors < 5) $error("o_busy high with no symbol held");
        busy_errors++;
        errors++;
      end
    end
  end

  // No progress for this long while work is queued is a deadlock
  always @(posedge clk) begin
    if (rst_n && announced.size() != 0 && cycle - last_progress > 60000) begin
      $fatal(1, "tb_xform: no symbol finished for 60000 cycles with %0d waiting", announced.size());
    end
    if (announced.size() == 0) last_progress = cycle;
  end

  initial begin
    real fraction;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    num_frames = 2;
    frame_len = 32;
    period_min = 2200;
    period_max = 3600;
    lost_percent = 0;
    blank_percent = 0;
    credit_delay_max = 400;
    divider_delay_max = 60;
    override_percent = 0;
    full_rate = 1'b0;
    case (scenario)
      "basic": begin
        num_frames = 3;
        lost_percent = 10;
        blank_percent = 10;
        credit_delay_max = 30000;
        divider_delay_max = 1500;
        override_percent = 5;
        period_min = 1500;
      end
      "drop": begin
        credit_delay_max = 3000;
        period_min = SYMBOL_CLOCKS;
      end
      "abort": begin
        frame_len = 32;
        credit_delay_max = 8000;
      end
      "reset": begin
        num_frames = 2;
      end
      "load": begin
        num_frames = 2;
        frame_len = 128;
        full_rate = 1'b1;
        credit_delay_max = 800;
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    void'($value$plusargs("frames=%d", num_frames));
    void'($value$plusargs("flen=%d", frame_len));

    abort = 1'b0;
    sym_valid = 1'b0;
    sym_info = '0;
    bank_busy[0] = 1'b0;
    bank_busy[1] = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) fb_pending[ch] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (scenario == "reset") begin
      // Reset in the middle of a block, then a clean frame
      fork
        run_frame(0, END_NORMAL);
        repeat (9 * SYMBOL_CLOCKS + $urandom_range(0, SYMBOL_CLOCKS)) @(posedge clk);
      join_any
      disable fork;
      @(negedge clk);
      $display("reset under traffic at cycle %0d, busy %0d", cycle, busy);
      rst_n <= 1'b0;
      reset_models();
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      repeat (4) @(posedge clk);
      if (busy || gate_req) begin
        $error("engine busy after reset");
        errors++;
      end
      run_frame(1, END_NORMAL);
    end else if (scenario == "abort") begin
      // Each abort case is run with a short symbol period, so that symbols
      // queue up, and is followed by a clean frame at a slow period
      for (int frame = 0; frame < ABORT_PLAN_LEN; frame++) begin
        bit aborted;
        aborted = (abort_plan[frame] != END_NORMAL);
        period_min = aborted ? 600 : 2200;
        period_max = aborted ? 1200 : 3600;
        run_frame(frame, abort_plan[frame]);
      end
    end else begin
      for (int frame = 0; frame < num_frames; frame++) run_frame(frame, END_NORMAL);
    end
    drain();
    measuring = 1'b0;

    // Every symbol accounted for, every bank and buffer free, credits all back
    if (symbols_done != symbol_count) begin
      $error("%0d symbols announced, %0d finished", symbol_count, symbols_done);
      errors++;
    end
    if (bank_busy[0] || bank_busy[1]) begin
      $error("symbol bank still held at the end");
      errors++;
    end
    if (fb_full != '0) begin
      $error("frequency buffer still full at the end");
      errors++;
    end
    repeat (credit_delay_max + 10) @(posedge clk);
    if (u_dut.u_sched.credits_r != CREDIT_W'(STAGE_GROUPS)) begin
      $error("staging credits %0d at the end", u_dut.u_sched.credits_r);
      errors++;
    end
    if (takes * NUM_CH != fft_blocks) begin
      $error("%0d reference takes for %0d FFT blocks", takes, fft_blocks);
      errors++;
    end

    fraction = real'(enabled_cycles) / real'(measured_cycles);
    $display("flush cycles during staging-credit stalls %0d", credit_stall_flushes);
    if (scenario == "basic" && credit_stall_flushes == 0) begin
      $error("no flush during a staging-credit stall was seen");
      errors++;
    end
    $display("%s: %0d symbols, %0d IFFT blocks checked, %0d tokens, worst end-to-end %.1f dB",
             scenario, symbol_count, blocks_checked, tokens_seen, worst_e2e);
    $display("engine enabled %0d of %0d cycles, %.2f%%", enabled_cycles, measured_cycles,
             100.0 * fraction);
    if (scenario == "drop" && tokens_seen != 9 * num_frames) begin
      $error("%0d tokens where symbols 8 to 16 of %0d frames were dropped", tokens_seen,
             num_frames);
      errors++;
    end
    if (scenario == "abort") begin
      for (int frame = 0; frame < ABORT_PLAN_LEN; frame++) begin
        int dropped;
        int processed;
        dropped   = frame_converted.exists(frame) ? frame_converted[frame] : 0;
        processed = frame_processed.exists(frame) ? frame_processed[frame] : 0;
        $display("abort: frame %0d (%s) %0d symbols processed, %0d dropped by the abort", frame,
                 abort_plan[frame].name(), processed, dropped);
        if (abort_plan[frame] == END_NORMAL && (processed != frame_len || dropped != 0)) begin
          $error("frame %0d after an abort: %0d of %0d symbols processed", frame, processed,
                 frame_len);
          errors++;
        end
        if ((abort_plan[frame] == END_IDLE || abort_plan[frame] == END_FRAME_START)
            && dropped == 0) begin
          $error("frame %0d: no waiting symbol for the abort to drop", frame);
          errors++;
        end
      end
      if (aborts_passed != 2) begin
        $error("%0d abort entries passed, expected 2", aborts_passed);
        errors++;
      end
    end
    if (busy_checked == 0 || idle_checked == 0) begin
      $error("o_busy never checked (%0d busy, %0d idle cycles)", busy_checked, idle_checked);
      errors++;
    end
    if (blocks_checked == 0) begin
      $error("no block checked");
      errors++;
    end
    if (full_rate) begin
      if (fraction > ENABLED_MAX) begin
        $error("engine enabled %.2f%% of cycles, above %.0f%%", 100.0 * fraction,
               100.0 * ENABLED_MAX);
        errors++;
      end
      if (tokens_seen != 0) begin
        $error("%0d symbols dropped at full rate", tokens_seen);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_xform: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "tb_xform: cycle watchdog");
  end

endmodule
