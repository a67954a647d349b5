// Transaction-level model on a synthesized scene, with files for the NumPy check
module tb_tlm;
  import lh_pkg::*;
  import lh_dv_pkg::*;

  localparam int NUM_TARGETS = 3;
  localparam int NOISE_GUARD = 8;
  localparam int PEAK_RADIUS = 1;
  localparam int BAD_LEVEL_SYMBOL = 5;
  localparam int BAD_LEVEL_BIN = 300;

  int errors = 0;

  lh_scene scene;
  lh_radio_synth synth;
  lh_tlm tlm;

  int num_symbols;
  int seed;
  int range_start;
  bit clutter_scene;
  bit near_scene;
  string name;
  string outdir;
  string prefix;
  int drop_list[$];
  real static_level;

  // Direct DFT of a random block against the FFT in both directions
  task automatic check_fft();
    real re[];
    real im[];
    real x_re[];
    real x_im[];
    real sum_re;
    real sum_im;
    real angle;
    real worst;
    int sizes[3] = '{FFT_N, 512, 8};

    foreach (sizes[s]) begin
      for (int direction = 0; direction < 2; direction++) begin
        re   = new[sizes[s]];
        im   = new[sizes[s]];
        x_re = new[sizes[s]];
        x_im = new[sizes[s]];
        for (int n = 0; n < sizes[s]; n++) begin
          x_re[n] = real'($urandom_range(65535)) - 32768.0;
          x_im[n] = real'($urandom_range(65535)) - 32768.0;
          re[n]   = x_re[n];
          im[n]   = x_im[n];
        end
        lh_fft::transform(re, im, sizes[s], direction == 1);

        worst = 0.0;
        for (int k = 0; k < sizes[s]; k += (sizes[s] > 64 ? 37 : 1)) begin
          sum_re = 0.0;
          sum_im = 0.0;
          for (int n = 0; n < sizes[s]; n++) begin
            angle = (direction == 1 ? 2.0 : -2.0) * lh_scene::PI * real'((k * n) % sizes[s]) / sizes[s];
            sum_re += x_re[n] * $cos(angle) - x_im[n] * $sin(angle);
            sum_im += x_re[n] * $sin(angle) + x_im[n] * $cos(angle);
          end
          if (sum_re - re[k] > worst || re[k] - sum_re > worst)
            worst = sum_re > re[k] ? sum_re - re[k] : re[k] - sum_re;
          if (sum_im - im[k] > worst || im[k] - sum_im > worst)
            worst = sum_im > im[k] ? sum_im - im[k] : im[k] - sum_im;
        end
        if (worst > 1.0e-6 * 32768.0 * sizes[s]) begin
          $display("ERROR: FFT size %0d direction %0d differs from the DFT by %g", sizes[s],
                   direction, worst);
          errors++;
        end
      end
    end
  endtask

  // Binary32 rounding against values from an independent converter. The last
  // one lies exactly halfway between two floats and rounds to the even one.
  task automatic check_binary32();
    real values[7] = '{1.0, 0.1, 1.0e-40, 3.4e38, -2.5, 6.02e23, 1.0000000596046448};
    logic [31:0] expected[7] = '{
        32'h3F80_0000,
        32'h3DCC_CCCD,
        32'h0001_16C2,
        32'h7F7F_C99E,
        32'hC020_0000,
        32'h66FE_F4F9,
        32'h3F80_0000
    };
    foreach (values[i]) begin
      if (lh_tlm::to_binary32(values[i]) != expected[i]) begin
        $display("ERROR: binary32 of %g is %h, expected %h", values[i], lh_tlm::to_binary32(
                 values[i]), expected[i]);
        errors++;
      end
      if (i < 6 && $bitstoreal(
              lh_tlm::binary32_to_bits64(expected[i])
          ) != $bitstoreal(
              lh_tlm::binary32_to_bits64(lh_tlm::to_binary32(values[i]))
          ))
        errors++;
    end
  endtask

  // Every cell as the hardware would write it passes the scoreboard bound
  task automatic check_cell_bits();
    real largest;
    int  failures;
    largest  = tlm.max_cell();
    failures = 0;
    for (int row = 0; row < RANGE_BINS; row++)
      for (int d = 0; d < num_symbols; d++)
        if (!tlm.cell_matches(row, d, tlm.cell_bits(row, d), largest)) failures++;
    if (failures != 0) begin
      $display("ERROR: %0d cells fail the scoreboard bound after binary32 rounding", failures);
      errors++;
    end
  endtask

  // Tapered slow-time window and subcarrier coefficients for the clutter scene
  task automatic load_tables();
    for (int m = 0; m < M_MAX; m++)
      tlm.window[m] =
          int'(65535.0 * (0.54 - 0.46 * $cos(2.0 * lh_scene::PI * m / (num_symbols - 1))));
    for (int k = 0; k < FFT_N; k++)
      tlm.coef[k] = 32768 +
          int'(32767.0 * $cos(2.0 * lh_scene::PI * lh_scene::signed_bin(k) / 2048.0));
  endtask

  task automatic write_meta();
    int fd;
    fd = $fopen({prefix, "_meta.txt"}, "w");
    $fdisplay(fd, "symbols %0d", num_symbols);
    $fdisplay(fd, "range_start %0d", range_start);
    $fdisplay(fd, "clutter_en %0d", tlm.clutter_en);
    $fdisplay(fd, "coef_en %0d", tlm.coef_en);
    $fdisplay(fd, "win_en %0d", tlm.win_en);
    $fwrite(fd, "scale");
    for (int i = 0; i < NUM_SCALES; i++) $fwrite(fd, " %0d", tlm.scale[i]);
    $fwrite(fd, "\ncoef");
    for (int k = 0; k < FFT_N; k++) $fwrite(fd, " %0d", tlm.coef[k]);
    $fwrite(fd, "\nwindow");
    for (int m = 0; m < M_MAX; m++) $fwrite(fd, " %0d", tlm.window[m]);
    $fwrite(fd, "\ndropped");
    foreach (drop_list[i]) $fwrite(fd, " %0d", drop_list[i]);
    $fwrite(fd, "\ntargets");
    for (int p = 0; p < NUM_TARGETS; p++)
      $fwrite(
          fd, " %0d %0d", scene.expected_row(p, range_start), scene.expected_column(p, num_symbols)
      );
    $fwrite(fd, "\n");
    $fclose(fd);
  endtask

  task automatic write_map();
    int fd;
    fd = $fopen({prefix, "_map.txt"}, "w");
    for (int row = 0; row < RANGE_BINS; row++) begin
      for (int d = 0; d < num_symbols; d++) $fwrite(fd, "%.17e ", tlm.map_cell(row, d));
      $fwrite(fd, "\n");
    end
    $fclose(fd);
  endtask

  // Peaks at the bins the scene geometry gives. Clutter reflectors are not
  // checked, and in the near scene the reflector's range sidelobes bury the
  // 10 m target next to Doppler bin 0, so the reflector is checked instead.
  task automatic check_peaks();
    int rows[$];
    int columns[$];
    int checked[$];
    int target_rows[$];
    int target_columns[$];
    int peak_row;
    int peak_column;
    real noise;
    real level;
    real absolute;

    for (int p = 0; p < scene.num_reflectors(); p++) begin
      rows.push_back(scene.expected_row(p, range_start));
      columns.push_back(scene.expected_column(p, num_symbols));
    end
    checked = '{0, 1, 2};
    if (near_scene) checked = '{0, 2, 3};
    target_rows = rows[0:NUM_TARGETS-1];
    target_columns = columns[0:NUM_TARGETS-1];
    noise = tlm.noise_floor(target_rows, target_columns, NOISE_GUARD);

    foreach (checked[i]) begin
      int p = checked[i];
      tlm.strongest_near(rows[p], columns[p], PEAK_RADIUS, peak_row, peak_column);
      absolute = 10.0 * $log10(tlm.map_cell(rows[p], columns[p]));
      level = absolute - 10.0 * $log10(noise);
      $display(
          "reflector %0d: %.1f m %.1f m/s, range bin %.2f, Doppler bin %.2f, cell (%0d, %0d) %.2f dB over noise, local peak (%0d, %0d)",
          p, scene.distance[p], scene.velocity[p], scene.range_bin(p), scene.doppler_bin(
          p, num_symbols), rows[p], columns[p], level, peak_row, peak_column);

      // Mean removal clears Doppler bin 0, where the stationary target sits
      if (clutter_scene && scene.velocity[p] == 0.0) begin
        $display("stationary target: %.2f dB without clutter removal, %.2f dB with it",
                 static_level - 10.0 * $log10(noise), level);
        if (static_level - absolute < 20.0) begin
          $display("ERROR: stationary target not removed by clutter removal");
          errors++;
        end
      end else if (peak_row != rows[p] || peak_column != columns[p] || level < 20.0) begin
        $display("ERROR: reflector %0d peak not at its expected cell", p);
        errors++;
      end
    end
  endtask

  initial begin
    int fd_samples;
    int fd_refs;
    int cp;
    int drop_count;
    int symbol;

    if (!$value$plusargs("tlm_symbols=%d", num_symbols)) num_symbols = 128;
    if (!$value$plusargs("tlm_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tlm_range_start=%d", range_start)) range_start = 0;
    if (!$value$plusargs("tlm_clutter=%d", clutter_scene)) clutter_scene = 1'b0;
    if (!$value$plusargs("tlm_near=%d", near_scene)) near_scene = 1'b0;
    if (!$value$plusargs("tlm_drops=%d", drop_count)) drop_count = 0;
    if (!$value$plusargs("tlm_name=%s", name)) name = "tlm";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    prefix = {outdir, "/", name};
    void'($urandom(seed));

    check_fft();
    check_binary32();

    // Scene
    scene = new(seed);
    scene.add_standard_targets();
    if (clutter_scene) begin
      scene.add_static_clutter();
      scene.data_code = 0;
      scene.reserved_bins = '{7, 100, 101, 900, 1000};
    end
    if (near_scene) scene.add_near_reflector();
    scene.finish();
    synth = new(scene);

    // Model settings
    tlm = new();
    tlm.range_start = range_start;
    tlm.start_frame(num_symbols);
    if (clutter_scene) begin
      load_tables();
      tlm.clutter_en = 1'b1;
      tlm.coef_en = 1'b1;
      tlm.win_en = 1'b1;
    end
    while (drop_list.size() < drop_count) begin
      symbol = $urandom_range(num_symbols - 1);
      if (!(symbol inside {drop_list})) drop_list.push_back(symbol);
    end

    // Symbols
    fd_samples = $fopen({prefix, "_samples.bin"}, "wb");
    fd_refs = $fopen({prefix, "_refs.bin"}, "wb");
    for (int m = 0; m < num_symbols; m++) begin
      synth.feed(tlm, m, m, clutter_scene && m == BAD_LEVEL_SYMBOL ? BAD_LEVEL_BIN : -1);
      cp = scene.cp_length(m);
      for (int c = 0; c < NUM_CH; c++) begin
        for (int n = 0; n < FFT_N; n++) begin
          $fwrite(fd_samples, "%u", {synth.sample_q[c][cp+n][15:0], synth.sample_i[c][cp+n][15:0]});
        end
      end
      for (int k = 0; k < FFT_N; k += 2) begin
        $fwrite(fd_refs, "%u", {synth.references[k+1], synth.references[k]});
      end
    end
    $fclose(fd_samples);
    $fclose(fd_refs);
    foreach (drop_list[i]) tlm.drop_symbol(drop_list[i]);

    // The same frame without clutter removal first, for the stationary target
    if (clutter_scene) begin
      tlm.clutter_en = 1'b0;
      tlm.finish_frame();
      static_level   = 10.0 * $log10(tlm.map_cell(scene.expected_row(2, range_start), 0));
      tlm.clutter_en = 1'b1;
    end
    tlm.finish_frame();

    write_meta();
    write_map();
    $display("M = %0d, mean symbol period %.4f us, %0d samples clipped", num_symbols,
             scene.mean_symbol_period() * 1.0e6, synth.clipped);

    // Counters
    if (tlm.symbols_dropped() != drop_list.size()) begin
      $display("ERROR: %0d symbols dropped, expected %0d", tlm.symbols_dropped(), drop_list.size());
      errors++;
    end
    if (tlm.ref_errors() != (clutter_scene ? 1 : 0)) begin
      $display("ERROR: %0d reference errors in the frame", tlm.ref_errors());
      errors++;
    end
    if (near_scene ? synth.clipped == 0 : synth.clipped != 0) begin
      $display("ERROR: %0d samples clipped", synth.clipped);
      errors++;
    end

    check_peaks();
    check_cell_bits();

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
