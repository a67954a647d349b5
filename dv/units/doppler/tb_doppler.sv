// Doppler engine testbench with a double-precision periodogram model
module tb_doppler;
  import lh_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real ROOT_HALF = 0.7071067811865476;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Stimulus and DUT wiring
  logic frame_in_valid = 1'b0;
  logic frame_in_ready;
  lh_be_frame_t frame_in = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  lh_dop_sample_t in_data = '0;
  lh_dop_tag_t in_tag = '0;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg = '0;
  logic tbl_valid = 1'b0;
  lh_tbl_req_t tbl_req = '0;
  logic tbl_ready;
  logic [15:0] tbl_rdata;
  logic frame_out_valid;
  logic frame_out_ready = 1'b0;
  lh_be_frame_t frame_out;
  logic cell_valid;
  logic cell_ready = 1'b0;
  logic [CELL_W-1:0] cell_data;
  lh_cell_tag_t cell_tag;
  logic chan_valid;
  logic chan_ready = 1'b0;
  lh_chan_value_t chan_data;
  lh_chan_tag_t chan_tag;
  logic gate_req;
  logic gate_force = 1'b0;
  logic test_en = 1'b0;
  logic gate_en;
  logic busy;

  // Control returns the request, or the debug override
  assign gate_en = gate_req || gate_force;

  lh_doppler u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (test_en),
      .i_frame_valid(frame_in_valid),
      .o_frame_ready(frame_in_ready),
      .i_frame      (frame_in),
      .i_in_valid   (in_valid),
      .o_in_ready   (in_ready),
      .i_in_data    (in_data),
      .i_in_tag     (in_tag),
      .i_ctx_cfg    (ctx_cfg),
      .i_tbl_valid  (tbl_valid),
      .i_tbl_req    (tbl_req),
      .o_tbl_ready  (tbl_ready),
      .o_tbl_rdata  (tbl_rdata),
      .o_frame_valid(frame_out_valid),
      .i_frame_ready(frame_out_ready),
      .o_frame      (frame_out),
      .o_cell_valid (cell_valid),
      .i_cell_ready (cell_ready),
      .o_cell_data  (cell_data),
      .o_cell_tag   (cell_tag),
      .o_chan_valid (chan_valid),
      .i_chan_ready (chan_ready),
      .o_chan_data  (chan_data),
      .o_chan_tag   (chan_tag),
      .o_gate_req   (gate_req),
      .i_gate_en    (gate_en),
      .o_busy       (busy)
  );

  // One frame with its samples and expected map
  class dop_frame;
    lh_be_frame_t rec;
    int m;
    bit win_en;
    bit win_bank;
    int xr[];
    int xi[];
    real power[];
    real bound[];
    int peak[];
    int id;
    bit exact;
    bit chan_en;
    real chan_re[];
    real chan_im[];
    real chan_bound[];

    function int index(int bin, int ch, int slow);
      return ((bin * NUM_CH + ch) * m) + slow;
    endfunction
  endclass

  int errors = 0;
  int window_shadow[2][M_MAX];
  dop_frame send_queue[$];
  dop_frame record_queue[$];
  dop_frame cell_frame;
  int cell_count;
  int frames_checked = 0;
  int cells_checked = 0;
  int peaks_checked = 0;
  int subnormal_cells = 0;
  int exact_cells = 0;
  int infinite_cells = 0;
  real worst_ratio = 0.0;
  int in_gap_pct = 0;
  int out_stall_pct = 0;
  int chan_pct = 0;
  int chan_stall_pct = 0;
  dop_frame chan_queue[$];
  int chan_count;
  int chan_checked = 0;
  int chan_exact = 0;
  real chan_worst_ratio = 0.0;
  int pace_num = 0;
  int pace_den = 0;
  bit driver_abort = 1'b0;
  bit driver_busy = 1'b0;
  longint last_sample_cycle;
  longint cycle = 0;
  longint enabled_cycles = 0;
  longint max_drain = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (gate_en) enabled_cycles <= enabled_cycles + 1;
  end

  function void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // Model: iterative radix-2 FFT in double precision
  function automatic void fft(inout real re[], inout real im[], input int n);
    int j = 0;
    for (int i = 1; i < n; i++) begin
      int bit_mask;
      bit_mask = n >> 1;
      while ((j & bit_mask) != 0) begin
        j ^= bit_mask;
        bit_mask >>= 1;
      end
      j |= bit_mask;
      if (i < j) begin
        real t;
        t = re[i];
        re[i] = re[j];
        re[j] = t;
        t = im[i];
        im[i] = im[j];
        im[j] = t;
      end
    end
    for (int len = 2; len <= n; len <<= 1) begin
      for (int start = 0; start < n; start += len) begin
        for (int k = 0; k < len / 2; k++) begin
          real c = $cos(TWO_PI * k / len);
          real s = -$sin(TWO_PI * k / len);
          int  a = start + k;
          int  b = start + k + len / 2;
          real br = re[b] * c - im[b] * s;
          real bi = re[b] * s + im[b] * c;
          re[b] = re[a] - br;
          im[b] = im[a] - bi;
          re[a] = re[a] + br;
          im[a] = im[a] + bi;
        end
      end
    end
  endfunction

  // Expected cells and the error bound of each. The datapath keeps a quarter
  // of an input LSB, so window rounding adds at most an eighth of an LSB per
  // component and sample, and so does each twiddle product rounding at every
  // node of its level. That error reaches an output through a sub-transform
  // as long as the level's blocks. Each 18-bit twiddle is also off by at most
  // 2^-16.5 of the node it multiplies.
  function automatic void model(dop_frame f);
    real re[];
    real im[];
    real x_bound[NUM_CH];
    real mag[NUM_CH][];
    real levels;
    f.power = new[RANGE_BINS * f.m];
    f.bound = new[RANGE_BINS * f.m];
    f.peak = new[RANGE_BINS];
    if (f.chan_en) begin
      f.chan_re = new[RANGE_BINS * NUM_CH * f.m];
      f.chan_im = new[RANGE_BINS * NUM_CH * f.m];
      f.chan_bound = new[RANGE_BINS * NUM_CH];
    end
    re = new[f.m];
    im = new[f.m];
    levels = (f.m == 512) ? 340.0 : 84.0;
    for (int bin = 0; bin < RANGE_BINS; bin++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        real amax = 0.0;
        mag[ch] = new[f.m];
        for (int s = 0; s < f.m; s++) begin
          real w = f.win_en ? window_shadow[f.win_bank][s] / 65536.0 : 1.0;
          re[s] = f.xr[f.index(bin, ch, s)] * w;
          im[s] = f.xi[f.index(bin, ch, s)] * w;
          if ($sqrt(re[s] * re[s] + im[s] * im[s]) > amax)
            amax = $sqrt(re[s] * re[s] + im[s] * im[s]);
        end
        fft(re, im, f.m);
        for (int d = 0; d < f.m; d++) mag[ch][d] = $sqrt(re[d] * re[d] + im[d] * im[d]);
        x_bound[ch] = 0.25 * ROOT_HALF * ((f.win_en ? f.m : 0) + levels) + (2.0 ** -14.5) * f.m * amax;
        if (f.chan_en) begin
          for (int d = 0; d < f.m; d++) begin
            f.chan_re[f.index(bin, ch, d)] = re[d];
            f.chan_im[f.index(bin, ch, d)] = im[d];
          end
          f.chan_bound[bin*NUM_CH+ch] = x_bound[ch];
        end
      end
      f.peak[bin] = 0;
      for (int d = 0; d < f.m; d++) begin
        real p = 0.0;
        real b = 0.0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          p += mag[ch][d] * mag[ch][d];
          b += 2.0 * mag[ch][d] * x_bound[ch] + x_bound[ch] * x_bound[ch];
        end
        f.power[bin*f.m+d] = p;
        f.bound[bin*f.m+d] = b;
        if (p > f.power[bin*f.m+f.peak[bin]]) f.peak[bin] = d;
      end
    end
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom_range(1, 1 << 30))) / (2.0 ** 30);
    real u2 = (real'($urandom_range(0, 1 << 30))) / (2.0 ** 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int clip18(real v);
    int r = int'(v);
    if (r > 131071) r = 131071;
    if (r < -131072) r = -131072;
    return r;
  endfunction

  // Scenes: 0 tones with noise, 1 noise of random level, 2 sparse bins,
  // 3 full-scale corners, 4 all zero, 5 one tone per bin at 20 dB SNR per
  // channel with noise from 1 to 64 LSB, 6 an impulse at the first symbol,
  // whose transform is flat and exact, so its cells are checked bit for bit
  function automatic dop_frame make_frame(int id, int ctx, lh_flen_e flen, int frame_exp,
                                          bit win_en, bit win_bank, int scene, bit headers_only);
    dop_frame f = new();
    f.id = id;
    f.rec.ctx = CTX_W'(ctx);
    f.rec.flen = flen;
    f.rec.frame_exp = EXP_W'(frame_exp);
    f.rec.headers_only = headers_only;
    f.m = flen_symbols(flen);
    f.win_en = win_en;
    f.win_bank = win_bank;
    f.chan_en = ($urandom_range(0, 99) < chan_pct);
    if (headers_only) return f;
    f.exact = (scene == 6) && !win_en;
    f.xr = new[RANGE_BINS * NUM_CH * f.m];
    f.xi = new[RANGE_BINS * NUM_CH * f.m];
    for (int bin = 0; bin < RANGE_BINS; bin++) begin
      int tone = $urandom_range(0, f.m - 1);
      real amp = 2.0 ** ($urandom_range(8, 16));
      real sigma = (scene == 1) ? 2.0 ** ($urandom_range(
          0, 13
      )) : (scene == 5) ? 2.0 ** ($urandom_range(
          0, 6
      )) : 16.0;
      bit live = (scene != 2) || ($urandom_range(0, 15) == 0);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        real phase = TWO_PI * $urandom_range(0, 999) / 1000.0;
        for (int s = 0; s < f.m; s++) begin
          real vr = 0.0;
          real vi = 0.0;
          int  k = f.index(bin, ch, s);
          if (scene == 5) amp = sigma * $sqrt(200.0);
          if (scene == 0 || scene == 2 || scene == 5) begin
            real arg = TWO_PI * tone * s / f.m + phase;
            vr = amp * $cos(arg) + sigma * gauss();
            vi = amp * $sin(arg) + sigma * gauss();
          end else if (scene == 1) begin
            vr = sigma * gauss();
            vi = sigma * gauss();
          end else if (scene == 6) begin
            if (s == 0) begin
              vr = real'($urandom_range(0, 262143)) - 131072.0;
              vi = real'($urandom_range(0, 262143)) - 131072.0;
            end
          end else if (scene == 3) begin
            vr = ($urandom_range(0, 1) == 1) ? 131071.0 : -131072.0;
            vi = ($urandom_range(0, 1) == 1) ? 131071.0 : -131072.0;
            if (bin % 2 == 0) begin
              vr = 131071.0;
              vi = 131071.0;
            end
          end
          f.xr[k] = live ? clip18(vr) : 0;
          f.xi[k] = live ? clip18(vi) : 0;
        end
      end
    end
    model(f);
    return f;
  endfunction

  // Table port
  task automatic table_access(bit write, bit bank, int index, int wdata, output int rdata);
    @(posedge clk);
    #1;
    tbl_valid = 1'b1;
    tbl_req.write = write;
    tbl_req.bank = bank;
    tbl_req.index = BIN_W'(index);
    tbl_req.wdata = 16'(wdata);
    do @(negedge clk); while (!tbl_ready);
    rdata = int'(tbl_rdata);
    @(posedge clk);
    #1;
    tbl_valid = 1'b0;
  endtask

  task automatic load_window(bit bank, int kind);
    int unused;
    for (int s = 0; s < M_MAX; s++) begin
      int word;
      if (kind == 0) word = int'(32767.5 * (1.0 - $cos(TWO_PI * s / M_MAX)));
      else word = $urandom_range(0, 65535);
      window_shadow[bank][s] = word;
      table_access(1'b1, bank, s, word, unused);
    end
  endtask

  task automatic check_window(bit bank, int count);
    int value;
    for (int n = 0; n < count; n++) begin
      int s = $urandom_range(0, M_MAX - 1);
      table_access(1'b0, bank, s, 0, value);
      if (value != window_shadow[bank][s])
        fail($sformatf(
             "window bank %0d entry %0d read %0d expected %0d",
             bank,
             s,
             value,
             window_shadow[bank][s]
             ));
    end
  endtask

  // Frame driver: record, then every sample with random gaps or a fixed pace
  task automatic drive_frame(dop_frame f);
    longint paced = 0;
    longint pace_start;
    @(posedge clk);
    #1;
    // A context keeps its snapshot while its frame is live, so the
    // configuration is set only as the record is offered
    set_ctx(int'(f.rec.ctx), f.win_en, f.win_bank);
    ctx_cfg[f.rec.ctx].chan_en = f.chan_en;
    frame_in_valid = 1'b1;
    frame_in = f.rec;
    do @(negedge clk); while (!frame_in_ready && !driver_abort);
    @(posedge clk);
    #1;
    frame_in_valid = 1'b0;
    record_queue.push_back(f);
    if (f.rec.headers_only) return;
    for (int bin = 0; bin < RANGE_BINS && !driver_abort; bin++) begin
      for (int ch = 0; ch < NUM_CH && !driver_abort; ch++) begin
        for (int s = 0; s < f.m && !driver_abort; s++) begin
          int k = f.index(bin, ch, s);
          if (pace_den != 0) begin
            if (paced == 0) pace_start = cycle;
            while (cycle < pace_start + (paced * pace_den) / pace_num) begin
              in_valid = 1'b0;
              @(posedge clk);
              #1;
            end
            paced++;
          end else begin
            while ($urandom_range(
                0, 99
            ) < in_gap_pct) begin
              in_valid = 1'b0;
              @(posedge clk);
              #1;
            end
          end
          in_valid = 1'b1;
          in_data.i = DOP_DATA_W'(f.xr[k]) <<< DOP_FRAC_W;
          in_data.q = DOP_DATA_W'(f.xi[k]) <<< DOP_FRAC_W;
          in_tag.ctx = f.rec.ctx;
          in_tag.bin = RANGE_W'(bin);
          in_tag.ch = CH_W'(ch);
          in_tag.first = (s == 0);
          in_tag.last = (s == f.m - 1);
          do @(negedge clk); while (!in_ready && !driver_abort);
          last_sample_cycle = cycle;
          @(posedge clk);
          #1;
          in_valid = 1'b0;
        end
      end
    end
  endtask

  initial begin
    forever begin
      dop_frame f;
      wait (send_queue.size() != 0);
      f = send_queue.pop_front();
      driver_busy = 1'b1;
      drive_frame(f);
      driver_busy = 1'b0;
    end
  end

  // Output readiness
  always @(posedge clk) begin
    #1;
    cell_ready <= ($urandom_range(0, 99) >= out_stall_pct);
    chan_ready <= ($urandom_range(0, 99) >= chan_stall_pct);
    frame_out_ready <= ($urandom_range(0, 99) >= out_stall_pct);
  end

  // Round to nearest even binary32, for values a double holds exactly
  function automatic logic [31:0] binary32(real value);
    real mant;
    real whole;
    int  e;
    if (value == 0.0) return 32'h0;
    if (value >= 2.0 ** 128) return 32'h7F80_0000;
    if (value < 2.0 ** -126) begin
      mant = value * (2.0 ** 149);
      e = -149;
    end else begin
      mant = value;
      e = 0;
      while (mant >= 2.0 ** 24) begin
        mant = mant / 2.0;
        e++;
      end
      while (mant < 2.0 ** 23) begin
        mant = mant * 2.0;
        e--;
      end
    end
    whole = $floor(mant);
    if (mant - whole > 0.5 || (mant - whole == 0.5 && $floor(whole / 2.0) * 2.0 != whole))
      whole += 1.0;
    if (e == -149) return 32'(longint'(whole));
    if (whole >= 2.0 ** 24) begin
      whole = whole / 2.0;
      e++;
    end
    if (e + 150 >= 255) return 32'h7F80_0000;
    return {1'b0, 8'(e + 150), 23'(longint'(whole - 2.0 ** 23))};
  endfunction

  function automatic real cell_real(logic [31:0] bits);
    int  e = int'(bits[30:23]);
    real frac = real'(bits[22:0]) / (2.0 ** 23);
    if (e == 0) return frac * (2.0 ** -126);
    return (1.0 + frac) * (2.0 ** (e - 127));
  endfunction

  // Record and cell monitors
  int  row_peak;
  real row_peak_value;
  real row_sum;
  real worst_pnr_db = 0.0;

  // Nothing is accepted while the engine is in reset
  bit  rst_seen;

  always @(negedge clk) begin
    if (!rst_n && (frame_in_ready || in_ready || tbl_ready))
      fail($sformatf(
           "ready in reset: frame %0d sample %0d table %0d", frame_in_ready, in_ready, tbl_ready));
    if (!rst_n && rst_seen && (frame_out_valid || cell_valid || busy))
      fail("output valid or busy after a reset edge");
    rst_seen = !rst_n;
  end

  always @(negedge clk) begin
    if (rst_n && frame_out_valid && frame_out_ready) begin
      dop_frame f;
      if (cell_frame != null) fail("frame record passed on before the previous frame finished");
      if (record_queue.size() == 0) fail("frame record with no frame sent");
      else begin
        f = record_queue.pop_front();
        if (frame_out != f.rec) fail($sformatf("frame %0d record mismatch", f.id));
        if (f.chan_en && !f.rec.headers_only) chan_queue.push_back(f);
        if (f.rec.headers_only) begin
          frames_checked++;
        end else begin
          cell_frame = f;
          cell_count = 0;
        end
      end
    end
    if (rst_n && cell_valid && cell_ready) begin
      if (cell_frame == null) fail("cell outside a frame");
      else check_cell(cell_frame);
    end
    if (rst_n && chan_valid && chan_ready) begin
      if (chan_queue.size() == 0) fail("channel map value outside a frame with CHAN_EN");
      else check_chan(chan_queue[0]);
    end
  end

  // Channel map values: each row of M outputs in the FFT's order (the Doppler
  // index bit-reversed), channels inside bins, each within the bound of its
  // channel's transform in units of a quarter input LSB
  function automatic int bit_reverse(int slot, int m);
    int reversed = 0;
    for (int b = 0; (1 << b) < m; b++) if (slot & (1 << b)) reversed |= m >> (b + 1);
    return reversed;
  endfunction

  function automatic void check_chan(dop_frame f);
    int row;
    int bin;
    int ch;
    int slot;
    int d;
    real got_re;
    real got_im;
    real error;
    real bound;
    row = chan_count / f.m;
    bin = row / NUM_CH;
    ch = row % NUM_CH;
    slot = chan_count % f.m;
    d = bit_reverse(slot, f.m);
    if (chan_tag.ctx != f.rec.ctx || int'(chan_tag.bin) != bin || int'(chan_tag.ch) != ch ||
        int'(chan_tag.doppler) != slot || chan_tag.row_last != (slot == f.m - 1) ||
        chan_tag.frame_last != (chan_count == RANGE_BINS * NUM_CH * f.m - 1))
      fail($sformatf("frame %0d channel value %0d tag ctx %0d bin %0d ch %0d slot %0d last %b%b",
                     f.id, chan_count, chan_tag.ctx, chan_tag.bin, chan_tag.ch, chan_tag.doppler,
                     chan_tag.row_last, chan_tag.frame_last));
    got_re = real'(chan_data.i) / 4.0;
    got_im = real'(chan_data.q) / 4.0;
    if (f.exact) begin
      chan_exact++;
      if (got_re != f.chan_re[f.index(bin, ch, d)] || got_im != f.chan_im[f.index(bin, ch, d)])
        fail($sformatf("frame %0d bin %0d ch %0d doppler %0d: %0d %0d, expected exactly %g %g",
                       f.id, bin, ch, d, chan_data.i, chan_data.q, 4.0 * f.chan_re[f.index(bin, ch, d)],
                       4.0 * f.chan_im[f.index(bin, ch, d)]));
    end
    error = $sqrt((got_re - f.chan_re[f.index(bin, ch, d)]) ** 2 +
                  (got_im - f.chan_im[f.index(bin, ch, d)]) ** 2);
    bound = f.chan_bound[bin*NUM_CH+ch] + 1.0e-9;
    if (error > bound)
      fail($sformatf("frame %0d bin %0d ch %0d doppler %0d: error %g over its bound %g", f.id, bin,
                     ch, d, error, bound));
    if (error / bound > chan_worst_ratio) chan_worst_ratio = error / bound;
    chan_checked++;
    chan_count++;
    if (chan_tag.frame_last) begin
      if (chan_count != RANGE_BINS * NUM_CH * f.m) fail("channel map ended early");
      void'(chan_queue.pop_front());
      chan_count = 0;
    end
  endfunction

  function automatic void check_cell(dop_frame f);
    int  bin;
    int  d;
    int  exp2;
    real scale;
    real expected;
    real tolerance;
    real got;
    bin = cell_count / f.m;
    d = cell_count % f.m;
    exp2 = 2 * $signed(f.rec.frame_exp);
    scale = 2.0 ** exp2;
    expected = f.power[bin*f.m+d] * scale;
    tolerance = f.bound[bin*f.m+d] * scale + expected * (2.0 ** -23) + 2.0 ** -149;
    got = 0.0;
    if (cell_tag.ctx != f.rec.ctx || int'(cell_tag.bin) != bin || int'(cell_tag.doppler) != d
        || cell_tag.row_last != (d == f.m - 1)
        || cell_tag.frame_last != (d == f.m - 1 && bin == RANGE_BINS - 1))
      fail($sformatf(
           "frame %0d cell %0d tag ctx %0d bin %0d doppler %0d row_last %0d frame_last %0d",
           f.id,
           cell_count,
           cell_tag.ctx,
           cell_tag.bin,
           cell_tag.doppler,
           cell_tag.row_last,
           cell_tag.frame_last
           ));
    if (cell_data[31]) fail($sformatf("frame %0d bin %0d doppler %0d negative cell", f.id, bin, d));
    if (f.exact) begin
      exact_cells++;
      if (cell_data != binary32(expected))
        fail($sformatf(
             "frame %0d bin %0d doppler %0d cell %h expected exactly %h",
             f.id,
             bin,
             d,
             cell_data,
             binary32(
                 expected
             )
             ));
    end
    if (expected >= 2.0 ** 128) begin
      if (cell_data != 32'h7F80_0000)
        fail($sformatf(
             "frame %0d bin %0d doppler %0d cell %h expected infinity", f.id, bin, d, cell_data));
    end else begin
      got = cell_real(cell_data);
      if (cell_data[30:23] == 8'hff || (got - expected > tolerance) || (expected - got > tolerance))
        fail($sformatf(
             "frame %0d bin %0d doppler %0d cell %g expected %g tolerance %g",
             f.id,
             bin,
             d,
             got,
             expected,
             tolerance
             ));
      if (expected == 0.0 && cell_data != 32'h0) fail("zero cell is not +0.0");
      if (tolerance > 0.0 && (got - expected) / tolerance > worst_ratio)
        worst_ratio = (got - expected) / tolerance;
      if (tolerance > 0.0 && (expected - got) / tolerance > worst_ratio)
        worst_ratio = (expected - got) / tolerance;
    end
    if (d == 0) row_sum = 0.0;
    row_sum += got;
    if (d == 0 || got > row_peak_value) begin
      row_peak = d;
      row_peak_value = got;
    end
    if (cell_data[30:23] == 8'h00 && cell_data[22:0] != '0) subnormal_cells++;
    if (cell_data == 32'h7F80_0000) infinite_cells++;
    cells_checked++;
    cell_count++;
    if (d == f.m - 1) begin
      // A clear peak must land in the model's bin
      real second = 0.0;
      for (int k = 0; k < f.m; k++)
      if (k != f.peak[bin] && f.power[bin*f.m+k] > second) second = f.power[bin*f.m+k];
      if (f.power[bin*f.m+f.peak[bin]] > 4.0 * second && f.power[bin*f.m+f.peak[bin]] > 0.0) begin
        real model_sum = 0.0;
        real model_pnr;
        real pnr;
        for (int k = 0; k < f.m; k++) model_sum += f.power[bin*f.m+k];
        model_pnr = 10.0 * $log10(
            f.power[bin*f.m+f.peak[bin]] * (f.m - 1) / (model_sum - f.power[bin*f.m+f.peak[bin]]));
        pnr = 10.0 * $log10(row_peak_value * (f.m - 1) / (row_sum - row_peak_value));
        if (pnr - model_pnr > worst_pnr_db) worst_pnr_db = pnr - model_pnr;
        if (model_pnr - pnr > worst_pnr_db) worst_pnr_db = model_pnr - pnr;
        if (worst_pnr_db > 0.5)
          fail($sformatf(
               "frame %0d bin %0d peak-to-noise %0.3f dB, model %0.3f dB", f.id, bin, pnr, model_pnr
               ));
        peaks_checked++;
        if (row_peak != f.peak[bin])
          fail($sformatf(
               "frame %0d bin %0d peak at %0d expected %0d", f.id, bin, row_peak, f.peak[bin]));
      end
    end
    if (cell_tag.frame_last) begin
      if (cell_count != RANGE_BINS * f.m) fail("frame_last before the end of the map");
      if (cycle - last_sample_cycle > max_drain) max_drain = cycle - last_sample_cycle;
      frames_checked++;
      cell_frame = null;
    end
  endfunction

  // Test sequences
  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic wait_frames(int count, int limit);
    int start = frames_checked;
    longint start_cycle = cycle;
    while (frames_checked < start + count) begin
      @(posedge clk);
      if (cycle - start_cycle > limit) begin
        fail($sformatf(
             "watchdog: %0d of %0d frames done after %0d cycles",
             frames_checked - start,
             count,
             limit
             ));
        return;
      end
    end
  endtask

  function automatic void set_ctx(int ctx, bit win_en, bit win_bank);
    ctx_cfg[ctx].win_en   = win_en;
    ctx_cfg[ctx].win_bank = win_bank;
  endfunction

  task automatic run_frame(int id, int ctx, lh_flen_e flen, int frame_exp, bit win_en, bit win_bank,
                           int scene);
    dop_frame f;
    f = make_frame(id, ctx, flen, frame_exp, win_en, win_bank, scene, 1'b0);
    send_queue.push_back(f);
  endtask

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tones";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_dut(4);
    repeat (2) @(posedge clk);

    case (test_name)
      // Tones at every size, window off and on in both banks, gaps and backpressure
      "tones": begin
        load_window(1'b0, 0);
        load_window(1'b1, 1);
        in_gap_pct = 20;
        out_stall_pct = 20;
        run_frame(0, 0, FLEN_128, 0, 1'b0, 1'b0, 0);
        run_frame(1, 1, FLEN_256, -3, 1'b1, 1'b0, 0);
        run_frame(2, 2, FLEN_512, 2, 1'b1, 1'b1, 0);
        run_frame(3, 0, FLEN_512, -2, 1'b1, 1'b0, 5);
        run_frame(4, 1, FLEN_256, 0, 1'b0, 1'b0, 5);
        wait_frames(5, 6_000_000);
      end

      // Size change 512, 128, 512 with headers-only records between
      "flen": begin
        load_window(1'b0, 0);
        in_gap_pct = 0;
        out_stall_pct = 0;
        run_frame(0, 0, FLEN_512, 1, 1'b1, 1'b0, 2);
        send_queue.push_back(make_frame(1, 1, FLEN_256, 0, 1'b0, 1'b0, 0, 1'b1));
        run_frame(2, 2, FLEN_128, -1, 1'b0, 1'b0, 0);
        send_queue.push_back(make_frame(3, 0, FLEN_128, 0, 1'b0, 1'b0, 0, 1'b1));
        run_frame(4, 1, FLEN_512, 0, 1'b0, 1'b0, 2);
        wait_frames(5, 3_000_000);
        if (max_drain > 2 * M_MAX + 200)
          fail($sformatf("last cell %0d cycles after the last sample", max_drain));
        $display("drain after last sample: %0d cycles at most", max_drain);
      end

      // Window tables: reads and writes of the idle bank while a frame runs
      "window": begin
        load_window(1'b0, 1);
        load_window(1'b1, 1);
        check_window(1'b0, 64);
        check_window(1'b1, 64);
        in_gap_pct = 10;
        out_stall_pct = 10;
        run_frame(0, 0, FLEN_128, 0, 1'b1, 1'b0, 1);
        wait (busy);
        for (int n = 0; n < 200; n++) begin
          int unused;
          int s;
          int word;
          s = $urandom_range(0, M_MAX - 1);
          word = $urandom_range(0, 65535);
          if ($urandom_range(0, 1) == 1) begin
            window_shadow[1][s] = word;
            table_access(1'b1, 1'b1, s, word, unused);
          end else check_window(1'b1, 1);
          check_window(1'b0, 1);
        end
        wait_frames(1, 2_000_000);
        run_frame(1, 1, FLEN_128, 0, 1'b1, 1'b1, 1);
        wait_frames(1, 2_000_000);
      end

      // Random frames, random gates forced on, backpressure
      "random": begin
        load_window(1'b0, 1);
        load_window(1'b1, 0);
        for (int n = 0; n < 8; n += 2) begin
          in_gap_pct = $urandom_range(0, 60);
          out_stall_pct = $urandom_range(0, 60);
          gate_force = (n == 2) || ($urandom_range(0, 3) == 0);
          test_en = (n == 4);
          for (int k = n; k < n + 2; k++) begin
            lh_flen_e flen;
            int frame_exp;
            int scene;
            bit headers_only;
            bit win_en;
            bit win_bank;
            flen = lh_flen_e'(($urandom_range(0, 4) == 0) ? 2 : $urandom_range(0, 1));
            frame_exp = $urandom_range(0, 24) - 12;
            scene = $urandom_range(0, 4);
            headers_only = ($urandom_range(0, 3) == 0);
            win_en = 1'($urandom_range(0, 1));
            win_bank = 1'($urandom_range(0, 1));
            send_queue.push_back(
                make_frame(k, k % NUM_CTX, flen, frame_exp, win_en, win_bank, scene, headers_only));
          end
          wait_frames(2, 4_000_000);
        end
      end

      // Cells held back long enough that the accumulator fills both banks
      "backpressure": begin
        longint stalled = 0;
        in_gap_pct = 0;
        out_stall_pct = 85;
        run_frame(0, 0, FLEN_128, 1, 1'b0, 1'b0, 0);
        run_frame(1, 1, FLEN_256, -1, 1'b0, 1'b0, 5);
        fork
          wait_frames(2, 4_000_000);
          while (frames_checked < 2) begin
            @(negedge clk);
            if (in_valid && !in_ready && busy && cell_frame != null) stalled++;
          end
        join
        $display("input held back in %0d cycles", stalled);
        if (stalled == 0) fail("the accumulator never held the input back");
      end

      // Float corners: zero map, infinity, subnormal and full-scale input
      "float": begin
        in_gap_pct = 0;
        out_stall_pct = 30;
        run_frame(0, 0, FLEN_128, 0, 1'b0, 1'b0, 4);
        run_frame(1, 1, FLEN_128, 40, 1'b0, 1'b0, 3);
        run_frame(2, 2, FLEN_128, -80, 1'b0, 1'b0, 1);
        run_frame(3, 0, FLEN_128, -100, 1'b0, 1'b0, 3);
        run_frame(4, 1, FLEN_256, -3, 1'b0, 1'b0, 6);
        run_frame(5, 2, FLEN_128, 38, 1'b0, 1'b0, 6);
        run_frame(6, 0, FLEN_512, -88, 1'b0, 1'b0, 6);
        wait_frames(7, 6_000_000);
        $display("cells checked bit for bit %0d", exact_cells);
        if (exact_cells == 0) fail("no exact cell");
        $display("subnormal cells %0d, infinite cells %0d", subnormal_cells, infinite_cells);
        if (subnormal_cells == 0 || infinite_cells == 0) fail("float corners not reached");
      end

      // Enabled fraction at full rate: one sample per 2740/1024 cycles
      "load": begin
        longint start_cycle;
        longint start_enabled;
        real fraction;
        int flen_code;
        lh_flen_e flen;
        if (!$value$plusargs("flen=%d", flen_code)) flen_code = 0;
        flen = lh_flen_e'(flen_code);
        pace_num = 1024;
        pace_den = 2740;
        out_stall_pct = 0;
        run_frame(0, 0, flen, 0, 1'b0, 1'b0, 1);
        wait (in_valid);
        start_cycle   = cycle;
        start_enabled = enabled_cycles;
        wait_frames(1, 2 * flen_symbols(flen) * 2740);
        while (cycle - start_cycle < flen_symbols(flen) * 2740) @(posedge clk);
        fraction = real'(enabled_cycles - start_enabled) / real'(cycle - start_cycle);
        $display("Doppler gate enabled %0d of %0d cycles (%0.2f%%) at M = %0d",
                 enabled_cycles - start_enabled, cycle - start_cycle, 100.0 * fraction,
                 flen_symbols(flen));
        if (fraction > 0.45) fail("enabled fraction above 45%");
      end

      // Reset in mid-frame, then a clean frame
      "reset": begin
        int unused;
        in_gap_pct = 10;
        out_stall_pct = 10;
        run_frame(0, 0, FLEN_256, 0, 1'b0, 1'b0, 0);
        repeat (60_000) @(posedge clk);
        driver_abort = 1'b1;
        wait (!driver_busy);
        @(posedge clk);
        #1;
        driver_abort = 1'b0;
        frame_in_valid = 1'b0;
        in_valid = 1'b0;
        rst_n = 1'b0;
        send_queue.delete();
        record_queue.delete();
        cell_frame = null;
        // The next record and a table write wait at the ports through reset
        run_frame(1, 1, FLEN_128, 3, 1'b0, 1'b0, 0);
        fork
          begin
            window_shadow[1][5] = 16'h1234;
            table_access(1'b1, 1'b1, 5, 16'h1234, unused);
          end
          begin
            repeat (4) @(posedge clk);
            #1;
            rst_n = 1'b1;
          end
        join
        table_access(1'b0, 1'b1, 5, 0, unused);
        if (unused != 16'h1234)
          fail($sformatf("window word written across reset reads %h", unused));
        wait_frames(1, 2_000_000);
      end

      // Channel map values beside the map, held back long enough that the
      // engine stalls for them, with an exact impulse frame
      "chan": begin
        longint stalled = 0;
        load_window(1'b0, 1);
        chan_pct = 100;
        chan_stall_pct = 60;
        in_gap_pct = 0;
        out_stall_pct = 10;
        run_frame(0, 0, FLEN_128, 0, 1'b0, 1'b0, 0);
        run_frame(1, 1, FLEN_256, -3, 1'b1, 1'b0, 5);
        run_frame(2, 2, FLEN_128, 2, 1'b0, 1'b0, 6);
        send_queue.push_back(make_frame(3, 0, FLEN_128, 0, 1'b0, 1'b0, 0, 1'b1));
        chan_pct = 50;
        run_frame(4, 1, FLEN_512, 1, 1'b1, 1'b0, 3);
        run_frame(5, 2, FLEN_128, -1, 1'b0, 1'b0, 1);
        fork
          wait_frames(6, 12_000_000);
          while (frames_checked < 6) begin
            @(negedge clk);
            if (in_valid && !in_ready && busy && chan_valid && !chan_ready) stalled++;
          end
        join
        repeat (20) @(posedge clk);
        if (chan_queue.size() != 0) fail("channel map values missing at the end");
        if (chan_exact == 0) fail("no channel value checked exactly");
        $display("channel values %0d (exact %0d), worst error %0.4f of its bound, input held %0d cycles",
                 chan_checked, chan_exact, chan_worst_ratio, stalled);
        if (stalled == 0) fail("the channel map never held the input back");
      end

      default: fail({"unknown test ", test_name});
    endcase

    repeat (20) @(posedge clk);
    if (busy) fail("engine busy at the end");
    if (cells_checked == 0 && test_name != "random") fail("no cell checked");
    $display("frames %0d, cells %0d, clear peaks %0d, worst error %0.4f of its bound",
             frames_checked, cells_checked, peaks_checked, worst_ratio);
    $display("largest peak-to-noise difference from the model %0.5f dB", worst_pnr_db);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_doppler: %0d errors", errors);
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 20_000_000;
    while (cycle < longint'(limit)) @(posedge clk);
    $fatal(1, "tb_doppler: cycle watchdog");
  end

endmodule
