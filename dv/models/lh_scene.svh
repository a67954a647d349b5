// Radar scene and transmitted reference shared by the radio, mapper and TLM
`ifndef LH_SCENE_SVH
`define LH_SCENE_SVH

class lh_scene;
  localparam real SPEED_OF_LIGHT = 299792458.0;
  localparam real PI = 3.14159265358979323846;
  localparam int ACTIVE_HALF = 396;
  localparam int RB_SUBCARRIERS = 12;
  localparam int SLOT_SYMBOLS = 14;

  // Numerology
  real carrier_hz = 28.0e9;
  real spacing_hz = 120.0e3;
  real sample_rate = 122.88e6;
  int cp_table[$];
  int marker_offset = 0;

  // Reflectors. Only scene targets set the noise level, and the near
  // reflector is also left out of the gain.
  real distance[$];
  real velocity[$];
  real rcs[$];
  real path_phase[$];
  bit counts_for_snr[$];
  bit counts_for_level[$];

  // Channels and levels
  real snr_db[NUM_CH] = '{default: 20.0};
  real backoff_db = 18.0;
  real channel_phase[NUM_CH];
  real noise_var[NUM_CH];
  real gain;

  // A block that serves part of an array gives each reflector an extra phase
  // on each channel (index p x NUM_CH + c), and draws its noise from streams
  // of its own. Empty phases and block 0 leave the scene as it was.
  real element_phase[$];
  int noise_block = 0;

  // Reference content
  bit guard_bands = 1'b1;
  bit dmrs_en = 1'b1;
  int data_code = 4;
  int reserved_bins[$];
  int blank_symbols[$];

  // Symbols whose subcarriers all carry one scale code (levels of 16-QAM for a
  // code without a constellation), and symbols with power only in bins
  // [narrow_lo, narrow_hi). A narrow symbol with a forced code carries that
  // code outside the band instead of nothing.
  int forced_codes[int];
  int narrow_symbols[$];
  int narrow_lo = 0;
  int narrow_hi = 0;

  int unsigned seed;

  // Second scenes: +scene_variant=N reseeds every scene and moves the standard targets
  static int variant = -1;

  static function int scene_variant();
    if (variant < 0) begin
      variant = 0;
      void'($value$plusargs("scene_variant=%d", variant));
    end
    return variant;
  endfunction

  function new(int unsigned seed = 1);
    this.seed = seed + 32'(1000 * scene_variant());
    cp_table.delete();
    for (int i = 0; i < CP_DEFAULT_COUNT; i++) cp_table.push_back(i == 0 ? 136 : 72);
  endfunction

  // Deterministic random numbers keyed by (stream, a, b), so that every model
  // draws the same value for the same symbol and bin in any call order
  static function longint unsigned mix64(longint unsigned x);
    x = x + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function longint unsigned hash(int stream, int a, int b);
    longint unsigned key;
    key = mix64({32'(stream), seed});
    key = mix64(key ^ 64'(unsigned'(a)));
    return mix64(key ^ (64'(unsigned'(b)) * 64'h2545_F491_4F6C_DD1D));
  endfunction

  function real uniform(int stream, int a, int b);
    return (real'(hash(stream, a, b) >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function void gaussian(int stream, int a, int b, output real re, output real im);
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(uniform(stream, a, 2 * b)));
    angle = 2.0 * PI * uniform(stream, a, 2 * b + 1);
    re = radius * $cos(angle);
    im = radius * $sin(angle);
  endfunction

  // Scene setup
  function void add_reflector(real dist_m, real vel_mps, real rcs_m2, bit is_target,
                              bit sets_level);
    distance.push_back(dist_m);
    velocity.push_back(vel_mps);
    rcs.push_back(rcs_m2);
    path_phase.push_back(0.0);
    counts_for_snr.push_back(is_target);
    counts_for_level.push_back(sets_level);
  endfunction

  // The three targets of the reference thesis, Table 3.2
  function void add_standard_targets();
    if (scene_variant() != 0) begin
      add_reflector(8.4, 9.4, 10.0, 1'b1, 1'b1);
      add_reflector(13.5, -14.0, 10.0, 1'b1, 1'b1);
      add_reflector(24.3, 0.0, 10.0, 1'b1, 1'b1);
      return;
    end
    add_reflector(6.0, -10.0, 10.0, 1'b1, 1'b1);
    add_reflector(10.0, 3.0, 10.0, 1'b1, 1'b1);
    add_reflector(21.0, 0.0, 10.0, 1'b1, 1'b1);
  endfunction

  // The near reflector is left out of the level setting, so its echo clips
  function void add_near_reflector(real dist_m = 3.0, real rcs_m2 = 10.0);
    add_reflector(dist_m, 0.0, rcs_m2, 1'b0, 1'b0);
  endfunction

  function void add_static_clutter();
    add_reflector(3.7, 0.0, 5.0, 1'b0, 1'b1);
    add_reflector(13.3, 0.0, 20.0, 1'b0, 1'b1);
    add_reflector(27.9, 0.0, 50.0, 1'b0, 1'b1);
    add_reflector(44.1, 0.0, 100.0, 1'b0, 1'b1);
  endfunction

  function int num_reflectors();
    return distance.size();
  endfunction

  function real wavelength();
    return SPEED_OF_LIGHT / carrier_hz;
  endfunction

  // Voltage attenuation of the reference thesis, equation 2.22
  function real amplitude(int p);
    real lambda;
    lambda = wavelength();
    return $sqrt(lambda * lambda * rcs[p] / ((4.0 * PI) ** 3 * distance[p] ** 4));
  endfunction

  function real delay(int p);
    return 2.0 * distance[p] / SPEED_OF_LIGHT;
  endfunction

  function real doppler_hz(int p);
    return 2.0 * velocity[p] * carrier_hz / SPEED_OF_LIGHT;
  endfunction

  // Motion. With motion set, a reflector starts at its distance at time 0,
  // the first sample of symbol 0, and closes at its velocity, so the delay
  // shrinks at 2 v / c as the Doppler above has it. The echo level stays that
  // of the starting distance, which holds the SNR over the run.
  bit motion = 1'b0;

  function real symbol_time(int symbol);
    return real'(symbol_start(symbol)) / sample_rate;
  endfunction

  function real distance_at(int p, real time_s);
    return motion ? distance[p] - velocity[p] * time_s : distance[p];
  endfunction

  function real delay_at(int p, real time_s);
    return motion ? 2.0 * distance_at(p, time_s) / SPEED_OF_LIGHT : delay(p);
  endfunction

  function real range_bin_at(int p, real time_s);
    return distance_at(p, time_s) / (SPEED_OF_LIGHT / (2.0 * FFT_N * spacing_hz));
  endfunction

  // Fix random phases, noise and gain once the reflectors are in place. The
  // SNR is the echo power of the scene targets per active subcarrier over the
  // noise power per bin, before the time-domain gain.
  function void finish();
    real target_power;
    real level_power;
    real strongest_noise;
    int  active_count;

    foreach (distance[p]) path_phase[p] = 2.0 * PI * uniform(1, p, 0);
    for (int c = 0; c < NUM_CH; c++) channel_phase[c] = 2.0 * PI * uniform(2, c, 0);

    target_power = 0.0;
    level_power  = 0.0;
    foreach (distance[p]) begin
      if (counts_for_snr[p]) target_power += amplitude(p) ** 2;
      if (counts_for_level[p]) level_power += amplitude(p) ** 2;
    end
    strongest_noise = 0.0;
    for (int c = 0; c < NUM_CH; c++) begin
      noise_var[c] = target_power / (10.0 ** (snr_db[c] / 10.0));
      if (noise_var[c] > strongest_noise) strongest_noise = noise_var[c];
    end

    active_count = 0;
    for (int k = 0; k < FFT_N; k++) if (active(k)) active_count++;
    gain = 32767.0 * 10.0 ** (-backoff_db / 20.0) /
        $sqrt(active_count * level_power + FFT_N * strongest_noise);
  endfunction

  // Symbol timing since the marker offset, in samples
  function int cp_length(int symbol);
    return cp_table[symbol%cp_table.size()];
  endfunction

  function longint symbol_start(int symbol);
    int period;
    int start;
    period = 0;
    foreach (cp_table[i]) period += cp_table[i] + FFT_N;
    start = symbol / cp_table.size() * period;
    for (int i = 0; i < symbol % cp_table.size(); i++) start += cp_table[i] + FFT_N;
    return longint'(start);
  endfunction

  // Clock cycle, counted from the marker, in which the last useful sample of a
  // symbol reaches the ports at 2.5 clocks per sample
  function longint air_end_cycle(int symbol);
    longint samples;
    int tail;
    tail = marker_offset + cp_length(symbol) + FFT_N;
    samples = symbol_start(symbol) + longint'(tail);
    return (5 * samples + 1) / 2;
  endfunction

  function real mean_symbol_period();
    return real'(symbol_start(cp_table.size())) / cp_table.size() / sample_rate;
  endfunction

  // Subcarrier plan
  static function int signed_bin(int bin);
    return bin < FFT_N / 2 ? bin : bin - FFT_N;
  endfunction

  function bit active(int bin);
    int offset;
    offset = signed_bin(bin);
    if (!guard_bands) return 1'b1;
    if (offset == 0 || offset > ACTIVE_HALF || offset < -ACTIVE_HALF) return 1'b0;
    foreach (reserved_bins[i]) if (reserved_bins[i] == bin) return 1'b0;
    return 1'b1;
  endfunction

  static function real norm_power(int code);
    return 2.0 * (4.0 ** code - 1.0) / 3.0;
  endfunction

  // Reference subcarrier: QPSK DMRS on even bins of symbols 2 and 11 of each
  // slot, data elsewhere with data_code, or a code per resource block and slot
  // when data_code is 0
  function lh_ref_sc_t reference(int symbol, int bin);
    lh_ref_sc_t sc;
    int code;
    int level_code;
    int side;
    int slot_symbol;
    bit in_band;

    sc = '0;
    if (symbol inside {blank_symbols}) return sc;
    if (!active(bin)) return sc;
    in_band = bin >= narrow_lo && bin < narrow_hi;
    if (symbol inside {narrow_symbols} && !in_band && !forced_codes.exists(symbol)) return sc;

    slot_symbol = symbol % SLOT_SYMBOLS;
    if (dmrs_en && (slot_symbol == 2 || slot_symbol == 11) && bin % 2 == 0) code = 1;
    else if (data_code != 0) code = data_code;
    else
      code = 1 + int'(hash(
          3, symbol / SLOT_SYMBOLS, (signed_bin(bin) + FFT_N) / RB_SUBCARRIERS
      ) % 64'd5);
    level_code = code;

    if (forced_codes.exists(symbol) && !(symbol inside {narrow_symbols} && in_band)) begin
      code = forced_codes[symbol];
      level_code = code >= 1 && code <= 5 ? code : 2;
    end

    side = 1 << level_code;
    sc.code = SCALE_CODE_W'(code);
    sc.i = LEVEL_W'(2 * int'(hash(4, symbol, 2 * bin) % 64'(side)) - side + 1);
    sc.q = LEVEL_W'(2 * int'(hash(4, symbol, 2 * bin + 1) % 64'(side)) - side + 1);
    return sc;
  endfunction

  // Transmitted symbol of a reference subcarrier, normalised to unit mean power
  static function void transmitted(lh_ref_sc_t sc, output real re, output real im);
    real norm;
    if (sc.code == 0) begin
      re = 0.0;
      im = 0.0;
      return;
    end
    norm = $sqrt(norm_power(int'(sc.code)));
    re   = real'(sc.i) / norm;
    im   = real'(sc.q) / norm;
  endfunction

  // Expected bins. Range follows equation 2.32 of the reference thesis, and
  // Doppler uses m = nu * T * M with the mean symbol period T.
  function real range_bin(int p);
    return distance[p] / (SPEED_OF_LIGHT / (2.0 * FFT_N * spacing_hz));
  endfunction

  function real doppler_bin(int p, int num_symbols);
    return doppler_hz(p) * mean_symbol_period() * num_symbols;
  endfunction

  static function int nearest(real x);
    return x >= 0.0 ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  function int expected_row(int p, int range_start);
    return nearest(range_bin(p)) - range_start;
  endfunction

  function int expected_column(int p, int num_symbols);
    int column;
    column = nearest(doppler_bin(p, num_symbols)) % num_symbols;
    return column < 0 ? column + num_symbols : column;
  endfunction
endclass

`endif
