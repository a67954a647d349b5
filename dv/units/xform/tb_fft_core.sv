// Engine testbench, lh_fft_core on a gated clock against a double-precision DFT
module tb_fft_core;
  import lh_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int HALF_SCALE = 2 ** 16;
  localparam int NUM_KINDS = 10;

  // Rounding noise is about 0.28 LSB squared per output component against
  // 2**22 / 3 of signal for uniform full-scale input, 67 dB, so we ask for 64 dB.
  // Every stage adds at most 0.71 LSB of error and every rotation another 1.0
  // for its table, so no component may be more than 14 LSB off.
  localparam real SQNR_MIN_DB = 64.0;
  localparam real MAX_ERROR_LSB = 14.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic gate_en;
  logic gclk;
  logic fresh_r;
  int   errors = 0;

  always #5 clk = !clk;

  logic in_valid;
  logic in_first;
  lh_blk_tag_t in_tag;
  lh_cplx_t [LANES-1:0] in_data;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic [BEAT_W-1:0] out_row;
  lh_blk_tag_t out_tag;
  lh_cplx_t [LANES-1:0] out_data;
  logic holding;
  logic holding_forward;

  lh_clock_gate u_gate (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_en     (gate_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  lh_fft_core u_dut (
      .i_clk            (gclk),
      .i_rst_n          (rst_n),
      .i_valid          (in_valid),
      .i_first          (in_first),
      .i_tag            (in_tag),
      .i_data           (in_data),
      .o_valid          (out_valid),
      .o_first          (out_first),
      .o_last           (out_last),
      .o_row            (out_row),
      .o_tag            (out_tag),
      .o_data           (out_data),
      .o_holding        (holding),
      .o_holding_forward(holding_forward)
  );

  // Twiddle table, swept against double precision
  logic [BIN_W-1:0] twiddle_index;
  lh_cplx_t twiddle;

  lh_fft_twiddle u_twiddle (
      .i_index  (twiddle_index),
      .o_twiddle(twiddle)
  );

  function automatic int round_nearest(real value);
    return (value < 0.0) ? -int'($floor(-value + 0.5)) : int'($floor(value + 0.5));
  endfunction

  task automatic check_twiddles();
    for (int m = 0; m < FFT_N; m++) begin
      int want_i;
      int want_q;
      twiddle_index = BIN_W'(m);
      #1;
      want_i = round_nearest(65536.0 * cos_table[m]);
      want_q = round_nearest(-65536.0 * sin_table[m]);
      if (int'(twiddle.i) != want_i || int'(twiddle.q) != want_q) begin
        $error("twiddle %0d is (%0d, %0d), expected (%0d, %0d)", m, int'(twiddle.i),
               int'(twiddle.q), want_i, want_q);
        errors++;
      end
    end
  endtask

  // Output registers changed at the last edge only if the gate was open
  always_ff @(posedge clk) begin
    if (!rst_n) fresh_r <= 1'b0;
    else fresh_r <= gate_en;
  end

  // Blocks, expected results and statistics
  class block_c;
    int xi[FFT_N];
    int xq[FFT_N];
    real ref_i[FFT_N];
    real ref_q[FFT_N];
    lh_blk_tag_t tag;
    string kind;
    bit statistical;
  endclass

  block_c expected[$];
  int corner_level = 0;
  real cos_table[FFT_N];
  real sin_table[FFT_N];
  int blocks_checked = 0;
  real worst_sqnr = 1000.0;
  real worst_error = 0.0;

  function automatic void reference(block_c block);
    for (int k = 0; k < FFT_N; k++) begin
      real acc_i = 0.0;
      real acc_q = 0.0;
      for (int n = 0; n < FFT_N; n++) begin
        int  m = (k * n) % FFT_N;
        real c = cos_table[m];
        real s = block.tag.inverse ? sin_table[m] : -sin_table[m];
        acc_i += block.xi[n] * c - block.xq[n] * s;
        acc_q += block.xi[n] * s + block.xq[n] * c;
      end
      block.ref_i[k] = acc_i / 1024.0;
      block.ref_q[k] = acc_q / 1024.0;
    end
  endfunction

  function automatic int clip(int value);
    if (value > HALF_SCALE) return HALF_SCALE;
    if (value < -HALF_SCALE) return -HALF_SCALE;
    return value;
  endfunction

  function automatic block_c make_block(int kind_sel);
    block_c block = new();
    int bin = $urandom_range(0, FFT_N - 1);
    int amp = $urandom_range(HALF_SCALE / 4, HALF_SCALE);
    block.statistical = 1'b0;
    case (kind_sel)
      0: begin
        block.kind = "uniform";
        block.statistical = 1'b1;
        foreach (block.xi[n]) begin
          block.xi[n] = int'($urandom_range(0, 2 * HALF_SCALE)) - HALF_SCALE;
          block.xq[n] = int'($urandom_range(0, 2 * HALF_SCALE)) - HALF_SCALE;
        end
      end
      1: begin
        block.kind = "corners";
        foreach (block.xi[n]) begin
          block.xi[n] = $urandom_range(0, 1) ? 65534 : -65534;
          block.xq[n] = $urandom_range(0, 1) ? 65534 : -65534;
        end
      end
      2: begin
        block.kind = "equal corners";
        foreach (block.xi[n]) begin
          block.xi[n] = 65534;
          block.xq[n] = 65534;
        end
      end
      3: begin
        block.kind = "alternating corners";
        foreach (block.xi[n]) begin
          block.xi[n] = (n % 2) ? -65534 : 65534;
          block.xq[n] = (n % 2) ? -65534 : 65534;
        end
      end
      4: begin
        block.kind = "impulse";
        foreach (block.xi[n]) begin
          block.xi[n] = 0;
          block.xq[n] = 0;
        end
        block.xi[bin] = HALF_SCALE;
        block.xq[bin] = -HALF_SCALE;
      end
      5: begin
        block.kind = "tone";
        foreach (block.xi[n]) begin
          int m = (bin * n) % FFT_N;
          block.xi[n] = clip(int'($floor(amp * cos_table[m] + 0.5)));
          block.xq[n] = clip(int'($floor(amp * sin_table[m] + 0.5)));
        end
      end
      6: begin
        block.kind = "lane corners";
        for (int t = 0; t < BEATS_PER_BLOCK; t++) begin
          int ci = $urandom_range(0, 1) ? 65534 : -65534;
          int cq = $urandom_range(0, 1) ? 65534 : -65534;
          for (int lane = 0; lane < LANES; lane++) begin
            block.xi[t+BEATS_PER_BLOCK*lane] = ci;
            block.xq[t+BEATS_PER_BLOCK*lane] = cq;
            {ci, cq} = {-cq, ci};
          end
        end
      end
      7: begin
        block.kind = "clipped tone";
        foreach (block.xi[n]) begin
          real angle = 2.0 * PI * ((bin * n) % FFT_N) / FFT_N + PI / 4.0;
          block.xi[n] = clip(int'($floor(92680.0 * $cos(angle) + 0.5)));
          block.xq[n] = clip(int'($floor(92680.0 * $sin(angle) + 0.5)));
        end
      end
      8: begin
        // Lane 0 only, with quarter turns every 64, 16 or 4 beats, so the
        // delay-feedback stages add up equal corners in front of a rotation
        int span = 64 >> (2 * (corner_level % 3));
        int ci = $urandom_range(0, 1) ? 65534 : -65534;
        int cq = $urandom_range(0, 1) ? 65534 : -65534;
        block.kind = "stage corners";
        corner_level++;
        for (int t = 0; t < BEATS_PER_BLOCK; t++) begin
          int turns = (t / span) % 4;
          int vi = ci;
          int vq = cq;
          for (int turn = 0; turn < turns; turn++) {vi, vq} = {-vq, vi};
          for (int lane = 0; lane < LANES; lane++) begin
            block.xi[t+BEATS_PER_BLOCK*lane] = vi;
            block.xq[t+BEATS_PER_BLOCK*lane] = vq;
          end
        end
      end
      default: begin
        block.kind = "zero";
        foreach (block.xi[n]) begin
          block.xi[n] = 0;
          block.xq[n] = 0;
        end
      end
    endcase
    block.tag.ctx = CTX_W'($urandom);
    block.tag.sym = SYM_W'($urandom);
    block.tag.ch = CH_W'($urandom);
    block.tag.inverse = 1'($urandom);
    block.tag.last = 1'($urandom);
    block.tag.blank = 1'($urandom);
    block.tag.exp = EXP_W'(int'($urandom_range(0, 40)) - 20);
    reference(block);
    return block;
  endfunction

  // Driver, 256 contiguous enabled beats a block with idle and flush cycles between
  task automatic drive(block_c block);
    expected.push_back(block);
    for (int t = 0; t < BEATS_PER_BLOCK; t++) begin
      @(negedge clk);
      gate_en  = 1'b1;
      in_valid = 1'b1;
      in_first = (t == 0);
      in_tag   = block.tag;
      for (int lane = 0; lane < LANES; lane++) begin
        in_data[lane].i = DATA_W'(block.xi[t+BEATS_PER_BLOCK*lane]);
        in_data[lane].q = DATA_W'(block.xq[t+BEATS_PER_BLOCK*lane]);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    in_first = 1'b0;
    in_data  = 'x;
    gate_en  = 1'b0;
  endtask

  task automatic gap(int cycles, int flush_percent);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      gate_en  = ($urandom_range(1, 100) <= flush_percent);
    end
  endtask

  // Monitor gathers a block by row, then compares
  int got_i[FFT_N];
  int got_q[FFT_N];
  bit [BEATS_PER_BLOCK-1:0] rows_seen;
  int beat_count = 0;

  task automatic check_block();
    block_c block;
    real signal = 0.0;
    real noise = 0.0;
    real worst = 0.0;
    real sqnr;
    if (expected.size() == 0) begin
      $error("output block with nothing expected");
      errors++;
      return;
    end
    block = expected.pop_front();
    if (!(&rows_seen)) begin
      $error("block %0d: rows missing", blocks_checked);
      errors++;
    end
    if (out_tag.exp != block.tag.exp + EXP_W'(10) || out_tag.ctx != block.tag.ctx
        || out_tag.sym != block.tag.sym || out_tag.ch != block.tag.ch
        || out_tag.inverse != block.tag.inverse || out_tag.last != block.tag.last
        || out_tag.blank != block.tag.blank) begin
      $error("block %0d: tag %p expected %p with exponent +10", blocks_checked, out_tag, block.tag);
      errors++;
    end
    for (int k = 0; k < FFT_N; k++) begin
      real error_i = got_i[k] - block.ref_i[k];
      real error_q = got_q[k] - block.ref_q[k];
      signal += block.ref_i[k] ** 2 + block.ref_q[k] ** 2;
      noise += error_i ** 2 + error_q ** 2;
      if ($sqrt(error_i ** 2 + error_q ** 2) > worst) worst = $sqrt(error_i ** 2 + error_q ** 2);
    end
    if (worst > worst_error) worst_error = worst;
    if (worst > MAX_ERROR_LSB) begin
      $error("block %0d (%s, %s): error %.2f LSB above %.1f", blocks_checked, block.kind,
             block.tag.inverse ? "ifft" : "fft", worst, MAX_ERROR_LSB);
      errors++;
    end
    if (block.statistical) begin
      sqnr = 10.0 * $log10(signal / noise);
      if (sqnr < worst_sqnr) worst_sqnr = sqnr;
      if (sqnr < SQNR_MIN_DB) begin
        $error("block %0d: SQNR %.1f dB below %.1f dB", blocks_checked, sqnr, SQNR_MIN_DB);
        errors++;
      end
    end
    blocks_checked++;
  endtask

  always @(negedge clk) begin
    if (rst_n && fresh_r && out_valid) begin
      if (out_first != (beat_count == 0) || out_last != (beat_count == BEATS_PER_BLOCK - 1)) begin
        $error("first/last flags wrong at output beat %0d", beat_count);
        errors++;
      end
      if (beat_count == 0) rows_seen = '0;
      if (rows_seen[out_row]) begin
        $error("row %0d twice in one block", out_row);
        errors++;
      end
      rows_seen[out_row] = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        got_i[LANES*out_row+lane] = out_data[lane].i;
        got_q[LANES*out_row+lane] = out_data[lane].q;
      end
      beat_count++;
      if (beat_count == BEATS_PER_BLOCK) begin
        check_block();
        beat_count = 0;
      end
    end
  end

  // Largest component after each rotation, to show the sqrt(2) peak is reached
  localparam int ROTATIONS = 4;
  localparam int PEAK_MIN = 90000;
  int rotation_peak[ROTATIONS];

  always @(negedge clk) begin
    for (int stage = 0; stage < ROTATIONS; stage++) begin
      if (rst_n && u_dut.stage_valid[stage]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int value_i;
          int value_q;
          value_i = u_dut.stage_data[stage][lane].i;
          value_q = u_dut.stage_data[stage][lane].q;
          if (value_i < 0) value_i = -value_i;
          if (value_q < 0) value_q = -value_q;
          if (value_i > rotation_peak[stage]) rotation_peak[stage] = value_i;
          if (value_q > rotation_peak[stage]) rotation_peak[stage] = value_q;
        end
      end
    end
  end

  // Sequences
  initial begin
    int num_random;
    if (!$value$plusargs("blocks=%d", num_random)) num_random = 40;
    for (int m = 0; m < FFT_N; m++) begin
      cos_table[m] = $cos(2.0 * PI * m / FFT_N);
      sin_table[m] = $sin(2.0 * PI * m / FFT_N);
    end
    check_twiddles();
    gate_en  = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_tag   = '0;
    in_data  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Directed blocks, every kind both ways back to back
    for (int kind_sel = 0; kind_sel < NUM_KINDS; kind_sel++) begin
      block_c block;
      block = make_block(kind_sel);
      block.tag.inverse = 1'b0;
      reference(block);
      drive(block);
      block = make_block(kind_sel);
      block.tag.inverse = 1'b1;
      reference(block);
      drive(block);
    end
    gap(300, 100);

    // Random kinds, directions and gaps
    for (int n = 0; n < num_random; n++) begin
      int kind_sel;
      kind_sel = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, NUM_KINDS - 1);
      drive(make_block(kind_sel));
      case ($urandom_range(
          0, 3
      ))
        0: ;
        1: gap($urandom_range(1, 20), 50);
        2: gap($urandom_range(1, 400), 0);
        default: gap($urandom_range(100, 700), 100);
      endcase
    end

    // Drain, then the engine must be empty
    while (expected.size() != 0) gap(1, 100);
    gap(5, 100);
    if (holding || holding_forward) begin
      $error("engine still holds a block after draining");
      errors++;
    end
    if (beat_count != 0) begin
      $error("partial output block of %0d beats", beat_count);
      errors++;
    end

    $display(
        "blocks checked %0d, worst SQNR %.1f dB (bound %.1f), worst error %.2f LSB (bound %.1f)",
        blocks_checked, worst_sqnr, SQNR_MIN_DB, worst_error, MAX_ERROR_LSB);
    if (blocks_checked < 2 * NUM_KINDS + num_random) begin
      $error("only %0d blocks checked", blocks_checked);
      errors++;
    end
    for (int stage = 0; stage < ROTATIONS; stage++) begin
      $display("largest component after rotation %0d: %0d", stage, rotation_peak[stage]);
      if (rotation_peak[stage] < PEAK_MIN) begin
        $error("rotation %0d never saw the sqrt(2) peak", stage);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_fft_core: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "tb_fft_core: cycle watchdog");
  end

endmodule
