// Transaction-level model of one frame, in double precision
`ifndef LH_TLM_SVH
`define LH_TLM_SVH

// Radix-2 FFT on real arrays, unnormalised in both directions
class lh_fft;
  localparam real PI = 3.14159265358979323846;
  localparam int TABLE_N = FFT_N;

  static real cos_table[];
  static real sin_table[];

  static function void build_table();
    cos_table = new[TABLE_N];
    sin_table = new[TABLE_N];
    for (int k = 0; k < TABLE_N; k++) begin
      cos_table[k] = $cos(2.0 * PI * k / TABLE_N);
      sin_table[k] = $sin(2.0 * PI * k / TABLE_N);
    end
  endfunction

  // Forward: X[k] = sum x[n] e^(-j2pi kn/n_points), inverse with e^(+j...)
  static function void transform(ref real re[], ref real im[], input int n_points,
                                 input bit inverse);
    int  j;
    int  bit_mask;
    int  half;
    int  step;
    real w_re;
    real w_im;
    real t_re;
    real t_im;
    real swap;

    if (cos_table.size() == 0) build_table();
    if (n_points < 2 || TABLE_N % n_points != 0 || (n_points & (n_points - 1)) != 0)
      $fatal(1, "lh_fft: unsupported size %0d", n_points);

    // Bit reversal
    j = 0;
    for (int i = 0; i < n_points - 1; i++) begin
      if (i < j) begin
        swap  = re[i];
        re[i] = re[j];
        re[j] = swap;
        swap  = im[i];
        im[i] = im[j];
        im[j] = swap;
      end
      bit_mask = n_points >> 1;
      while ((j & bit_mask) != 0) begin
        j ^= bit_mask;
        bit_mask >>= 1;
      end
      j |= bit_mask;
    end

    // Butterflies
    for (int span = 2; span <= n_points; span <<= 1) begin
      half = span / 2;
      step = TABLE_N / span;
      for (int base = 0; base < n_points; base += span) begin
        for (int k = 0; k < half; k++) begin
          w_re = cos_table[k*step];
          w_im = inverse ? sin_table[k*step] : -sin_table[k*step];
          t_re = w_re * re[base+k+half] - w_im * im[base+k+half];
          t_im = w_re * im[base+k+half] + w_im * re[base+k+half];
          re[base+k+half] = re[base+k] - t_re;
          im[base+k+half] = im[base+k] - t_im;
          re[base+k] += t_re;
          im[base+k] += t_im;
        end
      end
    end
  endfunction
endclass

class lh_tlm;
  // Frame configuration, as committed for the frame
  int num_symbols = 128;
  int range_start = 0;
  bit clutter_en = 1'b0;
  bit coef_en = 1'b0;
  bit win_en = 1'b0;
  int unsigned coef[FFT_N];
  int unsigned window[M_MAX];
  int unsigned scale[NUM_SCALES];

  // Range profiles of the frame, index (symbol * NUM_CH + channel) * RANGE_BINS + row
  real profile_re[];
  real profile_im[];
  bit received[M_MAX];
  bit dropped[M_MAX];
  bit blank[M_MAX];
  bit level_errors[M_MAX];
  int masked_bins[M_MAX];

  // Map, index row * num_symbols + Doppler bin
  real map[];

  // Channel spectra before the magnitude, kept on request, index
  // (channel * RANGE_BINS + row) * num_symbols + Doppler bin
  bit keep_channels = 1'b0;
  real chan_re[];
  real chan_im[];

  function new();
    scale = '{default: 0};
    scale[1] = int'(SCALE_QPSK);
    scale[2] = int'(SCALE_QAM16);
    scale[3] = int'(SCALE_QAM64);
    scale[4] = int'(SCALE_QAM256);
    scale[5] = int'(SCALE_QAM1024);
    coef = '{default: 0};
    window = '{default: 0};
    profile_re = new[M_MAX * NUM_CH * RANGE_BINS];
    profile_im = new[M_MAX * NUM_CH * RANGE_BINS];
    start_frame(num_symbols);
  endfunction

  function void start_frame(int symbols);
    num_symbols = symbols;
    received = '{default: 1'b0};
    dropped = '{default: 1'b0};
    blank = '{default: 1'b0};
    level_errors = '{default: 1'b0};
    masked_bins = '{default: 0};
    map = new[RANGE_BINS * num_symbols];
  endfunction

  // A level pair is usable when both levels are odd, which also rules out
  // -32 and a single zero level. Code 0 and the pair (0, 0) are zero power.
  static function bit level_ok(lh_ref_sc_t sc);
    return sc.i[0] && sc.q[0];
  endfunction

  // A bin is also masked by a zero scale register or, with coefficients on, a
  // zero coefficient, and we count those towards a blank symbol as well
  function bit masked(int bin, lh_ref_sc_t sc);
    if (sc.code == 0 || !level_ok(sc) || scale[sc.code] == 0) return 1'b1;
    return coef_en && coef[bin] == 0;
  endfunction

  static function bit level_error(lh_ref_sc_t sc);
    return !(sc.i == 0 && sc.q == 0) && !level_ok(sc);
  endfunction

  function int index(int symbol, int channel, int row);
    return (symbol * NUM_CH + channel) * RANGE_BINS + row;
  endfunction

  // Demodulate, divide and range-transform one received symbol
  function void add_symbol(int symbol, const ref int sample_i[NUM_CH][FFT_N],
                           const ref int sample_q[NUM_CH][FFT_N],
                           const ref lh_ref_sc_t references[FFT_N]);
    real re[];
    real im[];
    real factor[FFT_N];
    real ref_re[FFT_N];
    real ref_im[FFT_N];
    real y_re;
    real y_im;
    real magnitude;
    int masked_count;

    // Divider factors conj(L) R G W
    masked_count = 0;
    for (int k = 0; k < FFT_N; k++) begin
      if (level_error(references[k])) level_errors[symbol] = 1'b1;
      if (masked(k, references[k])) begin
        factor[k] = 0.0;
        ref_re[k] = 0.0;
        ref_im[k] = 0.0;
        masked_count++;
      end else begin
        magnitude = real'(references[k].i) ** 2 + real'(references[k].q) ** 2;
        factor[k] = real'(scale[references[k].code]) / 1024.0 / magnitude;
        if (coef_en) factor[k] = factor[k] * real'(coef[k]) / 65536.0;
        ref_re[k] = real'(references[k].i);
        ref_im[k] = -real'(references[k].q);
      end
    end
    masked_bins[symbol] = masked_count;
    received[symbol] = 1'b1;
    blank[symbol] = masked_count == FFT_N;

    re = new[FFT_N];
    im = new[FFT_N];
    for (int c = 0; c < NUM_CH; c++) begin
      for (int n = 0; n < FFT_N; n++) begin
        re[n] = real'(sample_i[c][n]);
        im[n] = real'(sample_q[c][n]);
      end
      lh_fft::transform(re, im, FFT_N, 1'b0);

      for (int k = 0; k < FFT_N; k++) begin
        y_re  = re[k] * ref_re[k] - im[k] * ref_im[k];
        y_im  = re[k] * ref_im[k] + im[k] * ref_re[k];
        re[k] = y_re * factor[k];
        im[k] = y_im * factor[k];
      end
      lh_fft::transform(re, im, FFT_N, 1'b1);

      for (int row = 0; row < RANGE_BINS; row++) begin
        profile_re[index(symbol, c, row)] = re[range_start+row];
        profile_im[index(symbol, c, row)] = im[range_start+row];
      end
    end
  endfunction

  function void drop_symbol(int symbol);
    dropped[symbol] = 1'b1;
  endfunction

  function bit processed(int symbol);
    return received[symbol] && !dropped[symbol] && !blank[symbol];
  endfunction

  // Slow-time window, clutter mean, Doppler FFT and channel sum
  function void finish_frame();
    real re[];
    real im[];
    real mean_re;
    real mean_im;
    real weight;
    int count;

    re = new[num_symbols];
    im = new[num_symbols];
    foreach (map[i]) map[i] = 0.0;
    if (keep_channels) begin
      chan_re = new[NUM_CH * RANGE_BINS * num_symbols];
      chan_im = new[NUM_CH * RANGE_BINS * num_symbols];
    end

    count = 0;
    for (int m = 0; m < num_symbols; m++) if (processed(m)) count++;

    for (int row = 0; row < RANGE_BINS; row++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        mean_re = 0.0;
        mean_im = 0.0;
        if (clutter_en && count > 0) begin
          for (int m = 0; m < num_symbols; m++) begin
            if (processed(m)) begin
              mean_re += profile_re[index(m, c, row)];
              mean_im += profile_im[index(m, c, row)];
            end
          end
          mean_re /= count;
          mean_im /= count;
        end

        for (int m = 0; m < num_symbols; m++) begin
          weight = win_en ? real'(window[m]) / 65536.0 : 1.0;
          if (processed(m)) begin
            re[m] = weight * (profile_re[index(m, c, row)] - mean_re);
            im[m] = weight * (profile_im[index(m, c, row)] - mean_im);
          end else begin
            re[m] = 0.0;
            im[m] = 0.0;
          end
        end
        lh_fft::transform(re, im, num_symbols, 1'b0);

        for (int d = 0; d < num_symbols; d++) begin
          map[row*num_symbols+d] += re[d] * re[d] + im[d] * im[d];
          if (keep_channels) begin
            chan_re[chan_index(c, row, d)] = re[d];
            chan_im[chan_index(c, row, d)] = im[d];
          end
        end
      end
    end
  endfunction

  function int chan_index(int channel, int row, int doppler);
    return (channel * RANGE_BINS + row) * num_symbols + doppler;
  endfunction

  // Largest channel spectrum magnitude of the frame
  function real max_chan();
    real largest;
    real value;
    largest = 0.0;
    foreach (chan_re[i]) begin
      value = chan_re[i] * chan_re[i] + chan_im[i] * chan_im[i];
      if (value > largest) largest = value;
    end
    return $sqrt(largest);
  endfunction

  function real map_cell(int row, int doppler);
    return map[row*num_symbols+doppler];
  endfunction

  // Round to the nearest binary32, ties to even. Verilator has no true
  // shortreal, so the rounding is done on the bits of the double.
  static function logic [31:0] to_binary32(real x);
    logic [63:0] bits;
    logic [52:0] significand;
    logic [52:0] kept;
    logic [52:0] rest;
    logic [52:0] half;
    int exponent;
    int shift;
    logic [31:0] magnitude;

    bits = $realtobits(x);
    if (bits[62:52] == 0) return {bits[63], 31'd0};
    if (bits[62:52] == 11'h7FF) return {bits[63], 8'hFF, bits[51:29] | {22'd0, |bits[51:0]}};

    significand = {1'b1, bits[51:0]};
    exponent = int'(bits[62:52]) - 1023 + 127;
    shift = exponent >= 1 ? 29 : 30 - exponent;
    if (shift > 54) return {bits[63], 31'd0};

    kept = significand >> shift;
    rest = significand - (kept << shift);
    half = 53'd1 << (shift - 1);
    if (rest > half || (rest == half && kept[0])) kept++;

    magnitude = exponent >= 1 ? (32'(exponent - 1) << 23) + kept[31:0] : kept[31:0];
    if (magnitude >= 32'h7F80_0000) magnitude = 32'h7F80_0000;
    return {bits[63], magnitude[30:0]};
  endfunction

  // The cell as the hardware writes it
  function logic [31:0] cell_bits(int row, int doppler);
    return to_binary32(map_cell(row, doppler));
  endfunction

  function real max_cell();
    real largest;
    largest = 0.0;
    foreach (map[i]) if (map[i] > largest) largest = map[i];
    return largest;
  endfunction

  // Scoreboard bound of the specification: |P - P_model| <= 2^-12 max(P) + 2^-8 P_model
  function bit cell_matches(int row, int doppler, logic [31:0] bits, real largest);
    real value;
    real expected;
    real difference;
    value = $bitstoreal(binary32_to_bits64(bits));
    expected = map_cell(row, doppler);
    difference = value > expected ? value - expected : expected - value;
    return difference <= largest / 4096.0 + expected / 256.0;
  endfunction

  static function logic [63:0] binary32_to_bits64(logic [31:0] bits);
    logic [22:0] fraction;
    int exponent;
    if (bits[30:23] == 8'hFF) return {bits[31], 11'h7FF, bits[22:0], 29'd0};
    if (bits[30:23] == 0) begin
      if (bits[22:0] == 0) return {bits[31], 63'd0};
      fraction = bits[22:0];
      exponent = -126;
      while (!fraction[22]) begin
        fraction = fraction << 1;
        exponent--;
      end
      fraction = fraction << 1;
      exponent--;
      return {bits[31], 11'(exponent + 1023), fraction, 29'd0};
    end
    return {bits[31], 11'(int'(bits[30:23]) - 127 + 1023), bits[22:0], 29'd0};
  endfunction

  // Counters the frame should leave behind
  function int symbols_done();
    int count;
    count = 0;
    for (int m = 0; m < num_symbols; m++) if (received[m] && !dropped[m]) count++;
    return count;
  endfunction

  // A symbol with level errors counts once in REF_ERRORS
  function int ref_errors();
    int count;
    count = 0;
    for (int m = 0; m < num_symbols; m++) if (received[m] && level_errors[m]) count++;
    return count;
  endfunction

  function int symbols_dropped();
    return num_symbols - symbols_done();
  endfunction

  // Local maxima over the 3 x 3 neighbourhood (circular in Doppler), largest first
  function void find_peaks(int count, output int rows[$], output int columns[$]);
    real values[$];
    real value;
    bit is_peak;
    int neighbour_row;
    int neighbour_column;
    int position;

    rows.delete();
    columns.delete();
    for (int row = 0; row < RANGE_BINS; row++) begin
      for (int d = 0; d < num_symbols; d++) begin
        value   = map_cell(row, d);
        is_peak = value > 0.0;
        for (int dr = -1; dr <= 1 && is_peak; dr++) begin
          for (int dd = -1; dd <= 1 && is_peak; dd++) begin
            neighbour_row = row + dr;
            neighbour_column = (d + dd + num_symbols) % num_symbols;
            if ((dr != 0 || dd != 0) && neighbour_row >= 0 && neighbour_row < RANGE_BINS)
              if (map_cell(
                      neighbour_row, neighbour_column
                  ) > value || (map_cell(
                      neighbour_row, neighbour_column
                  ) == value &&
                      neighbour_row * num_symbols + neighbour_column < row * num_symbols + d))
                is_peak = 1'b0;
          end
        end
        if (!is_peak) continue;

        position = 0;
        while (position < values.size() && values[position] >= value) position++;
        if (position >= count) continue;
        values.insert(position, value);
        rows.insert(position, row);
        columns.insert(position, d);
        if (values.size() > count) begin
          void'(values.pop_back());
          void'(rows.pop_back());
          void'(columns.pop_back());
        end
      end
    end
  endfunction

  // Largest cell within radius rows and Doppler bins (circular) of a cell
  function void strongest_near(int row, int column, int radius, output int peak_row,
                               output int peak_column);
    int r;
    int d;
    peak_row = row;
    peak_column = column;
    for (int dr = -radius; dr <= radius; dr++) begin
      for (int dd = -radius; dd <= radius; dd++) begin
        r = row + dr;
        d = (column + dd + num_symbols) % num_symbols;
        if (r >= 0 && r < RANGE_BINS && map_cell(r, d) > map_cell(peak_row, peak_column)) begin
          peak_row = r;
          peak_column = d;
        end
      end
    end
  endfunction

  // Mean of the cells more than guard rows from every listed row and more than
  // guard Doppler bins (circular) from every listed column
  function real noise_floor(const ref int rows[$], const ref int columns[$], input int guard);
    real sum;
    int  count;
    bit  excluded;
    int  distance;

    sum   = 0.0;
    count = 0;
    for (int row = 0; row < RANGE_BINS; row++) begin
      for (int d = 0; d < num_symbols; d++) begin
        excluded = 1'b0;
        foreach (rows[i]) begin
          distance = d - columns[i];
          if (distance < 0) distance = -distance;
          if (num_symbols - distance < distance) distance = num_symbols - distance;
          if ((row - rows[i] <= guard && rows[i] - row <= guard) || distance <= guard)
            excluded = 1'b1;
        end
        if (!excluded) begin
          sum += map_cell(row, d);
          count++;
        end
      end
    end
    return count > 0 ? sum / count : 0.0;
  endfunction
endclass

`endif
