// CFAR decision pipeline testbench, playing the detector wrapper
module tb_cfar_core;
  import lh_pkg::*;

  localparam int BG = 64;
  localparam int TIMEOUT = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Stimulus and DUT wiring
  logic start = 1'b0;
  lh_flen_e flen = FLEN_128;
  logic signed [EXP_W-1:0] frame_exp = '0;
  lh_cfar_cfg_t cfg = '0;
  logic cell_valid = 1'b0;
  logic cell_ready;
  logic [CELL_W-1:0] cell_data = '0;
  lh_cell_tag_t cell_tag = '0;
  logic det_valid;
  logic det_ready = 1'b0;
  lh_det_t det;
  logic done;
  logic pending;

  lh_cfar_core u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_flen      (flen),
      .i_frame_exp (frame_exp),
      .i_cfg       (cfg),
      .i_cell_valid(cell_valid),
      .o_cell_ready(cell_ready),
      .i_cell_data (cell_data),
      .i_cell_tag  (cell_tag),
      .o_det_valid (det_valid),
      .i_det_ready (det_ready),
      .o_det       (det),
      .o_done      (done),
      .o_pending   (pending)
  );

  // Frame under test
  int m;
  logic [CELL_W-1:0] map[RANGE_BINS][M_MAX];
  logic [63:0] xmap[RANGE_BINS][M_MAX];
  lh_det_t expected[$];
  lh_det_t got[$];
  int errors = 0;
  int checks = 0;
  int done_count = 0;
  int gap_percent = 0;
  int ready_percent = 100;
  bit stop_driver = 1'b0;

  // Expected values, from the rules of the specification

  function automatic logic [63:0] cell_x(logic [CELL_W-1:0] pattern, int e_frame);
    int e;
    int k;
    logic [63:0] sig;
    e   = int'(pattern[30:23]);
    sig = {40'd0, e != 0, pattern[22:0]};
    k   = ((e == 0) ? 1 : e) - 150 + 4 - 2 * e_frame;
    if (k >= 0) return sig << k;
    if (k <= -64) return '0;
    return sig >> (-k);
  endfunction

  // Binary32 of X x 2^(2E - 4) for an X of at most 24 significant bits
  function automatic logic [CELL_W-1:0] x_cell(longint unsigned x, int e_frame);
    int top;
    logic [63:0] norm;
    if (x == 0) return '0;
    top = 63;
    while (x[top] == 1'b0) top--;
    if (top > 23 && (x & ((64'd1 << (top - 23)) - 1)) != 0)
      $fatal(1, "x_cell: %0d is not exact", x);
    norm = (top >= 23) ? (x >> (top - 23)) : (x << (23 - top));
    return {1'b0, 8'(top + 2 * e_frame - 4 + 127), norm[22:0]};
  endfunction

  function automatic void compute_expected(int e_frame);
    int g_r;
    int t_r;
    int g_d;
    int t_d;
    g_r = int'(cfg.guard_r);
    t_r = int'(cfg.train_r);
    g_d = int'(cfg.guard_d);
    t_d = int'(cfg.train_d);
    expected.delete();
    for (int n = 0; n < RANGE_BINS; n++)
    for (int d = 0; d < m; d++) xmap[n][d] = cell_x(map[n][d], e_frame);

    for (int n = 0; n < RANGE_BINS; n++) begin
      for (int d = 0; d < m; d++) begin
        logic [127:0] lower;
        logic [127:0] upper;
        logic [127:0] sr;
        logic [127:0] sd;
        logic [63:0] train[$];
        bit lower_in;
        bit upper_in;
        bit peak;
        bit pass_r;
        bit pass_d;
        lh_det_t entry;

        // Range
        lower = 0;
        upper = 0;
        lower_in = (n - g_r - t_r >= 0);
        upper_in = (n + g_r + t_r <= RANGE_BINS - 1);
        for (int j = 1; j <= t_r; j++) begin
          if (lower_in) lower += xmap[n-g_r-j][d];
          if (upper_in) upper += xmap[n+g_r+j][d];
        end
        if (lower_in && upper_in) sr = lower + upper;
        else if (lower_in) sr = 2 * lower;
        else sr = 2 * upper;

        // Doppler
        train.delete();
        for (int j = 1; j <= t_d; j++) begin
          train.push_back(xmap[n][(d-g_d-j+m)%m]);
          train.push_back(xmap[n][(d+g_d+j)%m]);
        end
        if (cfg.os_mode) begin
          int rank;
          rank = int'(cfg.k) - 1;
          train.sort();
          sd = 128'(train[rank]);
        end else begin
          sd = 0;
          foreach (train[i]) sd += train[i];
        end

        // Peak
        peak = 1'b1;
        for (int a = -1; a <= 1; a++) begin
          for (int b = -1; b <= 1; b++) begin
            int nn;
            int dd;
            bit earlier;
            nn = n + a;
            dd = d + b;
            if ((a == 0 && b == 0) || nn < 0 || nn >= RANGE_BINS) continue;
            earlier = (a < 0) || (a == 0 && (dd + m) % m < d);
            dd = (dd + m) % m;
            if (earlier ? (xmap[n][d] <= xmap[nn][dd]) : (xmap[n][d] < xmap[nn][dd])) peak = 1'b0;
          end
        end

        pass_r = ((128'(xmap[n][d]) << 8) > 128'(cfg.alpha_r) * sr);
        pass_d = ((128'(xmap[n][d]) << 8) > 128'(cfg.alpha_d) * sd);
        if (pass_r && pass_d && peak && n >= int'(cfg.min_range) && n <= int'(cfg.max_range)) begin
          entry.row = RANGE_W'(n);
          entry.doppler = SYM_W'(d);
          entry.power = map[n][d];
          entry.range_sum = CFAR_SUM_W'(sr);
          entry.doppler_stat = CFAR_SUM_W'(sd);
          expected.push_back(entry);
        end
      end
    end
  endfunction

  // Maps

  function automatic void set_m(lh_flen_e value);
    flen = value;
    m = flen_symbols(value);
  endfunction

  // Smooth background in X: a row slope, so mirrored sums differ from
  // straight ones, and a small ripple along Doppler
  function automatic void fill_background(int e_frame);
    for (int n = 0; n < RANGE_BINS; n++)
    for (int d = 0; d < m; d++) map[n][d] = x_cell(longint'(BG + n + 3 * (d % 5)), e_frame);
  endfunction

  function automatic void fill_zero();
    for (int n = 0; n < RANGE_BINS; n++) for (int d = 0; d < m; d++) map[n][d] = '0;
  endfunction

  function automatic void put(int n, int d, longint unsigned x, int e_frame);
    map[n][d] = x_cell(x, e_frame);
  endfunction

  function automatic lh_cfar_cfg_t default_cfg();
    lh_cfar_cfg_t c;
    c.os_mode = 1'b0;
    c.k = CFAR_K_RESET;
    c.guard_r = 2'd2;
    c.train_r = 3'd4;
    c.guard_d = 3'd4;
    c.train_d = 4'd8;
    c.alpha_r = ALPHA_R_RESET;
    c.alpha_d = ALPHA_D_RESET;
    c.min_range = 8'd0;
    c.max_range = 8'd255;
    c.det_cap = DET_CAP_RESET;
    return c;
  endfunction

  // Checks

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endfunction

  function automatic string det_text(lh_det_t e);
    return $sformatf(
        "(%0d, %0d) power %08h SR %0d SD %0d",
        e.row,
        e.doppler,
        e.power,
        e.range_sum,
        e.doppler_stat
    );
  endfunction

  // The list must match the expected list entry by entry
  function automatic void check_list();
    checks++;
    if (got.size() != expected.size()) begin
      fail($sformatf("%0d detections, expected %0d", got.size(), expected.size()));
    end
    for (int i = 0; i < got.size() && i < expected.size(); i++) begin
      if (got[i] != expected[i]) begin
        fail($sformatf(
             "detection %0d is %s, expected %s", i, det_text(got[i]), det_text(expected[i])));
      end
    end
  endfunction

  // Cells worked out by hand must be in the expected list, and nothing else
  function automatic int at(int n, int d);
    return n * M_MAX + d;
  endfunction

  function automatic void check_cells(int cells[$]);
    checks++;
    if (expected.size() != cells.size()) begin
      fail($sformatf("reference has %0d detections, the case has %0d", expected.size(), cells.size()
           ));
    end
    foreach (cells[i]) begin
      bit found = 1'b0;
      foreach (expected[j]) begin
        if (at(int'(expected[j].row), int'(expected[j].doppler)) == cells[i]) found = 1'b1;
      end
      if (!found) fail($sformatf("no detection at (%0d, %0d)", cells[i] / M_MAX, cells[i] % M_MAX));
    end
  endfunction

  function automatic void check_sums(int n, int d, longint unsigned sr, longint unsigned sd);
    checks++;
    foreach (expected[j]) begin
      if (int'(expected[j].row) == n && int'(expected[j].doppler) == d) begin
        if (expected[j].range_sum != CFAR_SUM_W'(sr) || expected[j].doppler_stat != CFAR_SUM_W'(sd)) begin
          fail($sformatf(
               "(%0d, %0d): SR %0d SD %0d, worked out %0d and %0d",
               n,
               d,
               expected[j].range_sum,
               expected[j].doppler_stat,
               sr,
               sd
               ));
        end
        return;
      end
    end
    fail($sformatf("(%0d, %0d) not detected", n, d));
  endfunction

  // Wrapper side

  always @(negedge clk) begin
    if (rst_n && det_valid && det_ready) got.push_back(det);
    if (rst_n && done) done_count++;
  end

  always @(posedge clk) begin
    #1;
    det_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic drive_cells(int first_row, int last_row);
    for (int n = first_row; n <= last_row; n++) begin
      for (int d = 0; d < m; d++) begin
        while ($urandom_range(
            99
        ) < gap_percent) begin
          cell_valid <= 1'b0;
          @(posedge clk);
          #1;
        end
        if (stop_driver) break;
        cell_valid <= 1'b1;
        cell_data <= map[n][d];
        cell_tag.ctx <= '0;
        cell_tag.bin <= RANGE_W'(n);
        cell_tag.doppler <= SYM_W'(d);
        cell_tag.row_last <= (d == m - 1);
        cell_tag.frame_last <= (d == m - 1) && (n == RANGE_BINS - 1);
        do @(negedge clk); while (!cell_ready && !stop_driver);
        @(posedge clk);
        #1;
      end
    end
    cell_valid <= 1'b0;
  endtask

  task automatic start_frame(int e_frame);
    got.delete();
    @(posedge clk);
    #1;
    if (pending) fail("pending before the frame");
    if (cell_ready) fail("cell ready before the frame");
    frame_exp <= EXP_W'(e_frame);
    start <= 1'b1;
    @(posedge clk);
    #1;
    start <= 1'b0;
  endtask

  // One frame from i_start to o_done, with the list checked against the rules
  task automatic run_frame(int e_frame, int held_rows = 0);
    int start_done;
    int cycles;
    compute_expected(e_frame);
    start_done = done_count;
    start_frame(e_frame);
    if (held_rows > 0) begin
      // No work is pending while rows are missing
      drive_cells(0, held_rows - 1);
      cycles = 0;
      while (pending && cycles < held_rows * 4 * m) begin
        @(posedge clk);
        cycles++;
      end
      repeat (100) begin
        @(posedge clk);
        #1;
        if (pending) cycles = TIMEOUT;
      end
      checks++;
      if (cycles >= held_rows * 4 * m) fail($sformatf("pending with %0d rows in", held_rows));
      if (done_count != start_done) fail("done early");
      // Rows up to held_rows - 7 are decided by now
      foreach (expected[i]) begin
        if (int'(expected[i].row) <= held_rows - 7 && !(got.size() > i && got[i] == expected[i])) begin
          fail($sformatf("%s not handed over with %0d rows in", det_text(expected[i]), held_rows));
        end
      end
      if (got.size() > 0 && int'(got[$].row) > held_rows - 7)
        fail("row decided before its window was in");
    end
    drive_cells(held_rows, RANGE_BINS - 1);
    cycles = 0;
    while (done_count == start_done && cycles < TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TIMEOUT) fail("no done");
    repeat (20) @(posedge clk);
    #1;
    if (done_count != start_done + 1) fail($sformatf("%0d done pulses", done_count - start_done));
    if (pending) fail("pending after done");
    check_list();
    $display("frame M %0d E %0d: %0d detections", m, e_frame, got.size());
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n <= 1'b1;
  endtask

  // Tests

  task automatic test_isolated();
    set_m(FLEN_128);
    cfg = default_cfg();
    fill_background(0);
    put(100, 60, 64'd1 << 20, 0);
    put(180, 20, 64'd1 << 16, 0);
    compute_expected(0);
    check_cells('{at(100, 60), at(180, 20)});
    // Rows 94..97 and 103..106 of column 60, cells 48..55 and 65..72 of row
    // 100, whose ripple 3 x (d mod 5) adds up to 3 x (17 + 13)
    check_sums(100, 60, 8 * (BG + 100), 16 * (BG + 100) + 3 * (17 + 13));
    gap_percent   = 30;
    ready_percent = 100;
    run_frame(0);
  endtask

  // Ties: the first cell of a plateau in raster order is reported
  task automatic test_plateau();
    set_m(FLEN_128);
    cfg = default_cfg();
    fill_background(0);
    put(100, 60, 64'd1 << 20, 0);
    put(100, 61, 64'd1 << 20, 0);
    put(150, 30, 64'd1 << 18, 0);
    put(151, 30, 64'd1 << 18, 0);
    put(200, 90, 64'd1 << 18, 0);
    put(201, 89, 64'd1 << 18, 0);
    put(201, 91, 64'd1 << 18, 0);
    compute_expected(0);
    check_cells('{at(100, 60), at(150, 30), at(200, 90)});
    gap_percent = 10;
    run_frame(0);
  endtask

  // Targets at Doppler 0 and M - 1, and a plateau across the wrap
  task automatic test_wrap();
    set_m(FLEN_128);
    cfg = default_cfg();
    fill_background(0);
    put(50, 0, 64'd1 << 20, 0);
    put(60, 127, 64'd1 << 20, 0);
    put(70, 127, 64'd1 << 19, 0);
    put(70, 0, 64'd1 << 19, 0);
    put(90, 2, 64'd1 << 19, 0);
    compute_expected(0);
    check_cells('{at(50, 0), at(60, 127), at(70, 0), at(90, 2)});
    // Row 50, Doppler cells 123..116 (ripple 3, 2, 1, 0, 4, 3, 2, 1) and 5..12
    check_sums(50, 0, 8 * (BG + 50), 16 * (BG + 50) + 3 * (16 + 13));
    gap_percent = 5;
    run_frame(0);
  endtask

  // Rows 0 and 255 and the rows whose window leaves the map
  task automatic test_edges();
    set_m(FLEN_128);
    cfg = default_cfg();
    fill_background(0);
    put(0, 10, 64'd1 << 20, 0);
    put(255, 20, 64'd1 << 20, 0);
    put(1, 30, 64'd1 << 20, 0);
    put(254, 40, 64'd1 << 20, 0);
    put(5, 50, 64'd1 << 20, 0);
    put(6, 52, 64'd1 << 20, 0);
    put(250, 60, 64'd1 << 20, 0);
    compute_expected(0);
    check_cells('{at(0, 10), at(255, 20), at(1, 30), at(254, 40), at(5, 50), at(6, 52), at(250, 60)
                });
    // Column 10 (ripple 0): row 0 takes twice rows 3..6; row 255 twice rows 249..252
    check_sums(0, 10, 2 * (4 * BG + 3 + 4 + 5 + 6), 16 * BG + 3 * (13 + 13));
    check_sums(255, 20, 2 * (4 * BG + 249 + 250 + 251 + 252), 16 * (BG + 255) + 3 * (17 + 13));
    // Row 5 still mirrors, row 6 has both sides: 0..3 and 9..12
    check_sums(6, 52, 8 * BG + 0 + 1 + 2 + 3 + 9 + 10 + 11 + 12 + 8 * 3 * 2,
               16 * (BG + 6) + 3 * (13 + 19));
    run_frame(0);
  endtask

  // Row limits
  task automatic test_limits();
    set_m(FLEN_128);
    cfg = default_cfg();
    cfg.min_range = 8'd20;
    cfg.max_range = 8'd200;
    fill_background(0);
    put(19, 10, 64'd1 << 20, 0);
    put(20, 40, 64'd1 << 20, 0);
    put(200, 10, 64'd1 << 20, 0);
    put(201, 40, 64'd1 << 20, 0);
    compute_expected(0);
    check_cells('{at(20, 40), at(200, 10)});
    run_frame(0);
  endtask

  // Ordered statistic with the smallest rank, the widest window
  task automatic test_os_first();
    set_m(FLEN_128);
    cfg = default_cfg();
    cfg.os_mode = 1'b1;
    cfg.k = 5'd1;
    fill_background(0);
    put(100, 60, 64'd1 << 12, 0);
    put(100, 52, 64'd1 << 13, 0);
    put(100, 40, 64'd5000, 0);
    compute_expected(0);
    // Training of (100, 60): 51..55 and 65..72, smallest is d mod 5 = 0
    check_sums(100, 60, 8 * (BG + 100), BG + 100);
    // (100, 40) has (100, 52) among its training cells but not the smallest
    check_cells('{at(100, 60), at(100, 52), at(100, 40)});
    ready_percent = 50;
    run_frame(0);
  endtask

  // Ordered statistic with the largest rank and the narrowest settings
  task automatic test_os_last();
    set_m(FLEN_128);
    cfg = default_cfg();
    cfg.os_mode = 1'b1;
    cfg.guard_r = 2'd0;
    cfg.train_r = 3'd1;
    cfg.guard_d = 3'd0;
    cfg.train_d = 4'd3;
    cfg.k = 5'd6;
    cfg.alpha_r = 16'h0100;
    cfg.alpha_d = 16'h0100;
    fill_background(0);
    put(100, 60, 64'd1 << 12, 0);
    put(100, 62, 64'd1 << 11, 0);
    put(30, 0, 64'd1 << 12, 0);
    put(30, 126, 64'd1 << 11, 0);
    compute_expected(0);
    // Training of (100, 60): 57..59 and 61..63, largest is (100, 62)
    check_sums(100, 60, 2 * BG + 99 + 101, 1 << 11);
    check_sums(30, 0, 2 * BG + 29 + 31, 1 << 11);
    check_cells('{at(100, 60), at(30, 0)});
    run_frame(0);
  endtask

  // Back-to-back cells, many detections and a slow list writer
  task automatic test_backpressure();
    set_m(FLEN_128);
    cfg = default_cfg();
    cfg.alpha_r = '0;
    cfg.alpha_d = '0;
    fill_zero();
    for (int n = 0; n < RANGE_BINS; n += 3) begin
      for (int d = 1; d < m; d += 3) put(n, d, longint'(1 + n + d), 0);
    end
    compute_expected(0);
    checks++;
    if (expected.size() != 86 * 43)
      fail($sformatf("reference has %0d detections", expected.size()));
    gap_percent   = 0;
    ready_percent = 35;
    run_frame(0);
  endtask

  // Frame exponents, frame lengths and settings drawn at random
  task automatic test_random(int frames);
    for (int f = 0; f < frames; f++) begin
      int e_frame;
      int lengths [3] = '{128, 256, 512};
      set_m((f % 3 == 2) ? FLEN_256 : FLEN_128);
      if (f == frames - 1) set_m(FLEN_512);
      cfg = default_cfg();
      cfg.os_mode = 1'($urandom_range(1));
      cfg.guard_r = 2'($urandom_range(2));
      cfg.train_r = 3'($urandom_range(4, 1));
      cfg.guard_d = 3'($urandom_range(4));
      cfg.train_d = 4'($urandom_range(8, 1));
      cfg.k = 5'($urandom_range(2 * int'(cfg.train_d), 1));
      cfg.alpha_r = 16'($urandom_range(16'h0400));
      cfg.alpha_d = 16'($urandom_range(16'h0400));
      cfg.min_range = 8'($urandom_range(20));
      cfg.max_range = 8'($urandom_range(255, 230));
      e_frame = (f == 1) ? -70 : $urandom_range(20) - 10;
      for (int n = 0; n < RANGE_BINS; n++) begin
        for (int d = 0; d < m; d++) begin
          int exp_field;
          // Patterns that keep X below 2^63, with repeats for ties
          exp_field = $urandom_range(24) + 2 * e_frame + 136;
          if (exp_field < 0) exp_field = 0;
          if ($urandom_range(9) == 0) map[n][d] = (d > 0) ? map[n][d-1] : '0;
          else if ($urandom_range(30) == 0) map[n][d] = {1'b0, 8'(exp_field + 12), 23'($urandom)};
          else map[n][d] = {1'b0, 8'(exp_field), 23'($urandom)};
        end
      end
      gap_percent   = $urandom_range(3) * 10;
      ready_percent = 40 + $urandom_range(60);
      $display("frame %0d: M %0d E %0d cfg %h", f, lengths[int'(flen)], e_frame, cfg);
      run_frame(e_frame);
    end
  endtask

  // Reset with a frame half in, then a clean frame
  task automatic test_reset();
    int e_frame = 3;
    set_m(FLEN_128);
    cfg = default_cfg();
    fill_background(e_frame);
    put(100, 60, 64'd1 << 20, e_frame);
    put(10, 100, 64'd1 << 20, e_frame);
    gap_percent   = 0;
    ready_percent = 20;
    fork
      begin
        start_frame(e_frame);
        drive_cells(0, RANGE_BINS - 1);
      end
      begin
        repeat (40 * m) @(posedge clk);
        stop_driver = 1'b1;
      end
    join
    #1;
    cell_valid <= 1'b0;
    reset_dut();
    stop_driver = 1'b0;
    @(posedge clk);
    #1;
    if (cell_ready || det_valid || pending) fail("state left after reset");
    done_count = 0;
    compute_expected(e_frame);
    check_cells('{at(100, 60), at(10, 100)});
    run_frame(e_frame);
  endtask

  // Cells held back mid-frame, before and after the first pass
  task automatic test_idle();
    set_m(FLEN_128);
    cfg = default_cfg();
    fill_background(0);
    put(3, 5, 64'd1 << 20, 0);
    put(30, 5, 64'd1 << 20, 0);
    compute_expected(0);
    check_cells('{at(3, 5), at(30, 5)});
    run_frame(0, 4);
    run_frame(0, 20);
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "isolated";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_m(FLEN_128);
    cfg = default_cfg();
    reset_dut();
    repeat (2) @(posedge clk);
    case (test)
      "isolated": test_isolated();
      "plateau": test_plateau();
      "wrap": test_wrap();
      "edges": test_edges();
      "limits": test_limits();
      "os_first": test_os_first();
      "os_last": test_os_last();
      "backpressure": test_backpressure();
      "random": test_random(4);
      "reset": test_reset();
      "idle": test_idle();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (checks == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED %s (%0d checks)", test, checks);
    else $display("TEST FAILED %s: %0d errors", test, errors);
    $finish;
  end

endmodule
