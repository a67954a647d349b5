// Receive samples of a scene, one symbol of four channels at a time
`ifndef LH_RADIO_SVH
`define LH_RADIO_SVH

class lh_radio_synth;
  localparam real PI = 3.14159265358979323846;
  localparam int FULL_SCALE = 32767;

  lh_scene scene;

  // Delay phasor of each reflector on each bin
  real delay_re[][FFT_N];
  real delay_im[][FFT_N];

  // Last symbol made, with its cyclic prefix, per channel
  int length;
  int sample_i[NUM_CH][];
  int sample_q[NUM_CH][];
  int clipped;

  // Reference of the last symbol fed to the model
  lh_ref_sc_t references[FFT_N];

  function new(lh_scene scene);
    this.scene = scene;
    delay_re   = new[scene.num_reflectors()];
    delay_im   = new[scene.num_reflectors()];
    set_delays(0.0);
    clipped = 0;
  endfunction

  // Delay phasors at time_s, which matters only for a scene with motion
  function void set_delays(real time_s);
    real angle;
    for (int p = 0; p < scene.num_reflectors(); p++) begin
      for (int k = 0; k < FFT_N; k++) begin
        angle = -2.0 * PI * scene.delay_at(p, time_s) * lh_scene::signed_bin(k) * scene.spacing_hz;
        delay_re[p][k] = $cos(angle);
        delay_im[p][k] = $sin(angle);
      end
    end
  endfunction

  static function int to_sample(real x, ref int clip_count);
    if (x >= FULL_SCALE + 0.5) begin
      clip_count++;
      return FULL_SCALE;
    end
    if (x < -FULL_SCALE - 1.5) begin
      clip_count++;
      return -FULL_SCALE - 1;
    end
    return lh_scene::nearest(x);
  endfunction

  // Echo of every reflector on each bin, with the element phases of channel c
  // when c is 0 or more
  function void sum_paths(real time_s, int c, ref real echo_re[FFT_N], ref real echo_im[FFT_N]);
    real angle;
    real path_re;
    real path_im;
    for (int k = 0; k < FFT_N; k++) begin
      echo_re[k] = 0.0;
      echo_im[k] = 0.0;
    end
    for (int p = 0; p < scene.num_reflectors(); p++) begin
      angle = 2.0 * PI * time_s * scene.doppler_hz(p) + scene.path_phase[p];
      if (c >= 0) angle += scene.element_phase[p*NUM_CH+c];
      path_re = scene.amplitude(p) * $cos(angle);
      path_im = scene.amplitude(p) * $sin(angle);
      for (int k = 0; k < FFT_N; k++) begin
        echo_re[k] += path_re * delay_re[p][k] - path_im * delay_im[p][k];
        echo_im[k] += path_re * delay_im[p][k] + path_im * delay_re[p][k];
      end
    end
  endfunction

  // Frequency-domain echo of every reflector times the sent symbol, plus noise,
  // then the inverse transform, gain, cyclic prefix and clipping
  function void make_symbol(int symbol);
    real echo_re[FFT_N];
    real echo_im[FFT_N];
    real tx_re[FFT_N];
    real tx_im[FFT_N];
    real re[];
    real im[];
    real path_re;
    real path_im;
    real channel_re;
    real channel_im;
    real noise_re;
    real noise_im;
    real noise_sigma;
    real time_s;
    int cp;

    time_s = real'(scene.symbol_start(symbol)) / scene.sample_rate;
    if (scene.motion) set_delays(time_s);
    for (int k = 0; k < FFT_N; k++) begin
      lh_scene::transmitted(scene.reference(symbol, k), tx_re[k], tx_im[k]);
    end

    // Sum of paths before the channel phase
    if (scene.element_phase.size() == 0) sum_paths(time_s, -1, echo_re, echo_im);

    cp = scene.cp_length(symbol);
    length = cp + FFT_N;
    re = new[FFT_N];
    im = new[FFT_N];
    for (int c = 0; c < NUM_CH; c++) begin
      if (scene.element_phase.size() != 0) sum_paths(time_s, c, echo_re, echo_im);
      path_re = $cos(scene.channel_phase[c]);
      path_im = $sin(scene.channel_phase[c]);
      noise_sigma = $sqrt(scene.noise_var[c] / 2.0);
      for (int k = 0; k < FFT_N; k++) begin
        channel_re = echo_re[k] * path_re - echo_im[k] * path_im;
        channel_im = echo_re[k] * path_im + echo_im[k] * path_re;
        scene.gaussian(5 + 8 * scene.noise_block, symbol * NUM_CH + c, k, noise_re, noise_im);
        re[k] = tx_re[k] * channel_re - tx_im[k] * channel_im + noise_sigma * noise_re;
        im[k] = tx_re[k] * channel_im + tx_im[k] * channel_re + noise_sigma * noise_im;
      end
      lh_fft::transform(re, im, FFT_N, 1'b1);

      sample_i[c] = new[length];
      sample_q[c] = new[length];
      for (int n = 0; n < FFT_N; n++) begin
        sample_i[c][cp+n] = to_sample(scene.gain * re[n], clipped);
        sample_q[c][cp+n] = to_sample(scene.gain * im[n], clipped);
      end
      for (int n = 0; n < cp; n++) begin
        sample_i[c][n] = sample_i[c][FFT_N+n];
        sample_q[c][n] = sample_q[c][FFT_N+n];
      end
    end
  endfunction

  // Receiver noise alone, for samples outside the frames
  function void make_noise(int block, int count);
    real noise_re;
    real noise_im;
    real sigma;
    length = count;
    for (int c = 0; c < NUM_CH; c++) begin
      sigma = scene.gain * $sqrt(scene.noise_var[c] * FFT_N / 2.0);
      sample_i[c] = new[count];
      sample_q[c] = new[count];
      for (int n = 0; n < count; n++) begin
        scene.gaussian(6 + 8 * scene.noise_block, block * NUM_CH + c, n, noise_re, noise_im);
        sample_i[c][n] = to_sample(sigma * noise_re, clipped);
        sample_q[c][n] = to_sample(sigma * noise_im, clipped);
      end
    end
  endfunction
  // Make a symbol and hand its useful samples and its reference to a frame of
  // the model as symbol frame_symbol. A bad_bin of 0 or more gets the level
  // fault of the mapper model (I level 2).
  function void feed(lh_tlm tlm, int frame_symbol, int symbol, int bad_bin = -1);
    int useful_i[NUM_CH][FFT_N];
    int useful_q[NUM_CH][FFT_N];
    int cp;

    make_symbol(symbol);
    cp = scene.cp_length(symbol);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int n = 0; n < FFT_N; n++) begin
        useful_i[c][n] = sample_i[c][cp+n];
        useful_q[c][n] = sample_q[c][cp+n];
      end
    end
    for (int k = 0; k < FFT_N; k++) references[k] = scene.reference(symbol, k);
    if (bad_bin >= 0) begin
      references[bad_bin].i = LEVEL_W'(2);
      if (references[bad_bin].code == 0) references[bad_bin].code = SCALE_CODE_W'(1);
    end
    tlm.add_symbol(frame_symbol, useful_i, useful_q, references);
  endfunction
endclass

`endif
