// Late references, frame skips, blank symbols from zero gains, and aborts

// Receive beats joined over the four channels. From each marker beat on we
// keep the cycle in which every joined beat was complete, so sample n of a run
// (counted from the marker beat's earlier sample) was accepted in cycle
// joined_cycle[n / 2].
longint rx_taken[NUM_CH];
longint rx_joined = 0;
longint run_marker_beat = -1;
bit run_marker_armed = 1'b0;
longint joined_cycle[$];
longint ref_first_cycle[$];
longint ref_last_cycle[$];
bit ref_in_packet = 1'b0;
longint ref_held = 0;
longint ref_held_longest = 0;
longint ref_held_end = -1;
longint abort_write_cycle = -1;

always @(posedge clk) begin
  longint least;
  if (!rst_n) begin
    rx_taken = '{default: 0};
    rx_joined = 0;
    run_marker_beat = -1;
    run_marker_armed = 1'b0;
    ref_in_packet = 1'b0;
  end else begin
    if (tx_marker) run_marker_armed = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (rx_tvalid[c] && rx_tready[c]) begin
        if (c == 0 && run_marker_armed) begin
          run_marker_armed = 1'b0;
          run_marker_beat  = rx_taken[0];
          joined_cycle.delete();
          ref_first_cycle.delete();
          ref_last_cycle.delete();
        end
        rx_taken[c]++;
      end
    end
    least = rx_taken[0];
    for (int c = 1; c < NUM_CH; c++) if (rx_taken[c] < least) least = rx_taken[c];
    while (rx_joined < least) begin
      if (run_marker_beat >= 0 && rx_joined >= run_marker_beat) joined_cycle.push_back(cycle);
      rx_joined++;
    end

    // Reference packets of the run, by arrival, and the longest wait on the port
    ref_held = ref_tvalid && !ref_tready ? ref_held + 1 : 0;
    if (ref_held > ref_held_longest) begin
      ref_held_longest = ref_held;
      ref_held_end = cycle;
    end
    if (ref_tvalid && ref_tready) begin
      if (!ref_in_packet) ref_first_cycle.push_back(cycle);
      ref_in_packet = !ref_tlast;
      if (ref_tlast) ref_last_cycle.push_back(cycle);
    end

    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL &&
        apb_pwdata[CTRL_ABORT])
      abort_write_cycle = cycle;
  end
end

// Samples of a run, counted from the marker beat
function automatic longint first_useful_sample(lh_scene scene, int symbol);
  return longint'(scene.marker_offset) + scene.symbol_start(symbol) +
      longint'(scene.cp_length(symbol));
endfunction

task automatic wait_sample(longint sample);  /*verilator no_inline_task*/
  while (longint'(joined_cycle.size()) <= sample / 2) @(posedge clk);
endtask

function automatic longint sample_cycle(longint sample);
  if (longint'(joined_cycle.size()) <= sample / 2) return -1;
  return joined_cycle[sample/2];
endfunction

// Drops for a reference that lags the air, from the buffering rules. A symbol
// is dropped when both symbol buffers are full at its first useful sample. A
// buffer is free once the engine has read its four channels (four blocks of
// 256 beats), which it starts when the whole reference symbol is in and the
// engine is done with the symbol before (2048 engine clocks per symbol).
// What the specification leaves open is bracketed: the mapper's stalls, the
// pipeline latencies, and a flush of the engine before a dropped symbol
// passes. The prediction stands only if every corner gives the same drops,
// with some margin.
localparam longint READ_SLACK = 300;
localparam longint ENGINE_SLACK = 300;
localparam longint FLUSH_SLACK = 1500;
localparam longint DROP_MARGIN = 64;

function automatic void late_drops_corner(
    lh_scene scene, int num_symbols, longint late, longint packet, longint read_extra,
    longint engine_extra, longint flush, output int drops[$], output longint margin);
  longint release_at[$];
  longint engine_free;
  longint first;
  longint start;
  longint distance;
  int busy;

  drops.delete();
  margin = 64'd1 << 40;
  engine_free = 0;
  for (int s = 0; s < num_symbols; s++) begin
    first = (5 * first_useful_sample(scene, s)) / 2;
    busy  = 0;
    foreach (release_at[i]) begin
      if (release_at[i] > first) busy++;
      distance = release_at[i] > first ? release_at[i] - first : first - release_at[i];
      if (distance < margin) margin = distance;
    end
    if (busy >= 2) begin
      drops.push_back(s);
      engine_free += flush;
    end else begin
      start = scene.air_end_cycle(s) + late + packet;
      if (engine_free > start) start = engine_free;
      release_at.push_back(start + longint'(FFT_N) + read_extra);
      engine_free = start + longint'(2 * FFT_N) + engine_extra;
    end
  end
endfunction

function automatic bit predict_late_drops(lh_scene scene, int num_symbols, longint late,
                                          int stall_cap, output int drops[$]);
  int corner_drops[$];
  longint margin;
  longint least;
  bit agree;

  agree = stall_cap >= 0;
  least = 64'd1 << 40;
  for (int corner = 0; corner < 16; corner++) begin
    late_drops_corner(scene, num_symbols, late, corner[0] ? longint'(512 + stall_cap + 1) : 512,
                      corner[1] ? READ_SLACK : 0, corner[2] ? ENGINE_SLACK : 0,
                      corner[3] ? FLUSH_SLACK : 0, corner_drops, margin);
    if (corner == 0) drops = corner_drops;
    else if (corner_drops.size() != drops.size()) agree = 1'b0;
    else foreach (drops[i]) if (corner_drops[i] != drops[i]) agree = 1'b0;
    if (margin < least) least = margin;
  end
  $display("reference %0d clocks late: %0d of %0d symbols dropped by the buffering rules, %0s",
           late, drops.size(), num_symbols, agree ? $sformatf("closest call %0d clocks", least)
           : "not the same in every corner");
  return agree && least >= DROP_MARGIN;
endfunction

// Longest reference lag without a drop. Symbol s sits complete in its buffer
// from its last useful sample, and symbol s + 2 needs that buffer at its own
// first useful sample, one useful part and two prefixes later. With two short
// prefixes that is 72 + 1024 + 72 samples, or 2920 clocks. In that time the
// whole reference symbol must come in (512 beats, at most one per clock) and
// the engine must read the four channels (four blocks of 256 beats), so the
// first reference beat may come at most 2920 - 512 - 1024 = 1384 clocks after
// the symbol's last useful sample. The four-symbol reference store holds only
// references that come early, so it gives a late stream nothing. We take the
// mapper's stalls (capped per packet) and an allowance for the pipeline
// latencies, which the specification does not give, off that figure.
localparam longint SYMBOL_WAIT_MIN = 5 * (72 + longint'(FFT_N) + 72) / 2;
localparam longint LATE_REF_LIMIT = SYMBOL_WAIT_MIN - longint'(FFT_N / 2) - longint'(FFT_N);
localparam longint LATE_STALL_CAP = 32;
localparam longint LATENCY_ALLOWANCE = 32;
localparam longint LATE_REF_MAX = LATE_REF_LIMIT - LATE_STALL_CAP - LATENCY_ALLOWANCE;

task automatic test_late_ref_max();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  longint  lag;
  longint  least_lag;
  longint  least_slack;
  longint  slack;
  longint  last_sample;

  start_block();
  scene = standard_scene(23);
  u_mapper_a.late_cycles = LATE_REF_MAX;
  u_mapper_a.stall_percent = 20;
  u_mapper_a.stall_cap = int'(LATE_STALL_CAP);
  $display("reference %0d clocks after each symbol's last useful sample, limit %0d",
           u_mapper_a.late_cycles, LATE_REF_LIMIT);
  run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(M, 0, 0, 0);

  // The stimulus really was that late, and this is how close it came
  if (ref_first_cycle.size() != M || ref_last_cycle.size() != M) begin
    fail($sformatf("%0d reference packets seen, expected %0d", ref_last_cycle.size(), M));
    return;
  end
  least_lag   = 64'd1 << 40;
  least_slack = 64'd1 << 40;
  for (int s = 0; s < M; s++) begin
    last_sample = first_useful_sample(scene, s) + FFT_N - 1;
    lag = ref_first_cycle[s] - sample_cycle(last_sample);
    if (lag < least_lag) least_lag = lag;
    if (s + 2 < M) begin
      slack = sample_cycle(first_useful_sample(scene, s + 2)) - ref_last_cycle[s];
      if (slack < least_slack) least_slack = slack;
    end
  end
  $display(
      "reference at least %0d clocks late, and at least %0d clocks before the buffer is needed",
      least_lag, least_slack);
  if (least_lag < u_mapper_a.late_cycles - 40)
    fail($sformatf(
         "reference only %0d clocks late, the test needs %0d", least_lag, u_mapper_a.late_cycles));
endtask

// Five frames while the map headers get no write response, so the first three
// frames keep their contexts and the fourth finds none free. The responses are
// let go once the skip is counted, and the fifth frame takes a context again.
task automatic test_frame_skip();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int SKIPPED = 3;
  localparam longint SKIP_LIMIT = 1_500_000;
  lh_scene scene;
  logic [31:0] value;
  longint since;

  start_block();
  scene = standard_scene(25);
  planned_skips[SKIPPED] = 1'b1;
  u_mem.add_hold_range(64'(MAP_HDR_BASE), 64'(MAP_HDR_BASE + 40'(NUM_CTX * MAP_HDR_BYTES)));
  fork
    run_frames(scene, '{M, M, M, M, M}, '{0, 0, 0, 0, 0}, 1'b0, 1'b0);

    begin
      // Held frames end far past the latency target
      @(posedge clk);
      foreach (frames[i]) if (frames[i].seq < SKIPPED) frames[i].latency_target = 1'b0;

      since = cycle;
      do begin
        repeat (500) @(posedge clk);
        reg_read(REG_FRAMES_SKIPPED, value);
        if (cycle - since > SKIP_LIMIT) begin
          fail("no frame skipped with every context held");
          break;
        end
      end while (value == 0);
      reg_read(REG_STATUS, value);
      $display("cycle %0d: frame skipped, STATUS %h", cycle, value);
      if (value[STATUS_CTX_LIVE_LSB+:NUM_CTX] != '1)
        fail($sformatf("frame skipped with live contexts %b", value[STATUS_CTX_LIVE_LSB+:NUM_CTX]));
      reg_read(REG_FRAME_SEQ, value);
      if (value != SKIPPED)
        fail($sformatf("FRAME_SEQ %0d at the skip, expected %0d", value, SKIPPED));
      foreach (frames[i])
      if (frames[i].checked) fail($sformatf("frame %0d finished while held", frames[i].seq));
      u_mem.clear_hold_ranges();
    end
  join
  wait_frames_checked(DRAIN_LIMIT);
  $display("longest wait of a reference beat: %0d cycles, up to cycle %0d", ref_held_longest,
           ref_held_end);
  check_counters(5 * M, M, 1, 0);
endtask

// Symbols that carry power but divide to nothing: a scale code whose register
// is 0 from reset (6), a code whose register software wrote to 0 (5), power
// only in bins whose coefficient is 0, and the last two together. Clutter
// removal must leave every one of them out of the mean, which static clutter
// in the scene makes visible.
task automatic test_zero_scale_blank();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int ZERO_CODE = 6;
  localparam int CLEARED_CODE = 5;
  int reset_zero[$] = '{5, 16, 88};
  int written_zero[$] = '{13, 60, 102};
  int coef_zero[$] = '{30, 71, 115};
  int mixed[$] = '{50, 94};
  int blank_expected[$];
  lh_scene scene;
  frame_rec f;
  lh_ref_sc_t sc;
  int powered;
  int row;
  int sensitive;
  real largest;

  scene = new(27);
  scene.add_standard_targets();
  scene.add_static_clutter();
  scene.marker_offset = MARKER_OFFSET;
  scene.data_code = 0;
  scene.narrow_lo = 200;
  scene.narrow_hi = 216;
  foreach (reset_zero[i]) scene.forced_codes[reset_zero[i]] = ZERO_CODE;
  foreach (written_zero[i]) scene.forced_codes[written_zero[i]] = CLEARED_CODE;
  foreach (coef_zero[i]) scene.narrow_symbols.push_back(coef_zero[i]);
  foreach (mixed[i]) begin
    scene.narrow_symbols.push_back(mixed[i]);
    scene.forced_codes[mixed[i]] = ZERO_CODE;
  end
  scene.finish();
  blank_expected = {reset_zero, written_zero, coef_zero, mixed};

  start_block();
  make_tables(scene, M);
  write_tables();
  reg_write(REG_SCALE_BASE + 12'(4 * CLEARED_CODE), 32'h0);
  model_scale[CLEARED_CODE] = 0;
  model_coef_en = 1'b1;
  model_clutter = 1'b1;
  cfg_extra[FCFG_COEF_EN] = 1'b1;
  cfg_extra[FCFG_CLUTTER_EN] = 1'b1;
  run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(M, 0, 0, 0);

  // The model agrees on which symbols are blank, and each had reference power
  f = frames[0];
  for (int m = 0; m < M; m++)
    if (f.tlm.blank[m] != (m inside {blank_expected}))
      fail($sformatf("model: symbol %0d blank %0b", m, f.tlm.blank[m]));
  foreach (blank_expected[i]) begin
    powered = 0;
    for (int k = 0; k < FFT_N; k++) begin
      sc = scene.reference(blank_expected[i], k);
      if (sc.code != 0 && sc.i != 0) powered++;
    end
    if (powered == 0) fail($sformatf("symbol %0d has no reference power", blank_expected[i]));
  end

  // The map check can tell: with blank symbols in the clutter mean as zeros,
  // cells on the rows of the stationary reflectors leave the error bound
  largest   = f.tlm.max_cell();
  sensitive = 0;
  for (int p = 0; p < scene.num_reflectors(); p++) begin
    if (scene.velocity[p] != 0.0) continue;
    row = scene.expected_row(p, 0);
    for (int d = 0; d < M; d++)
    if (!f.tlm.cell_matches(row, d, lh_tlm::to_binary32(mean_fault_cell(f.tlm, row, d)), largest))
      sensitive++;
  end
  $display(
      "%0d cells on the rows of stationary reflectors would fail with blank symbols in the mean",
      sensitive);
  if (sensitive == 0) fail("blank symbols in the clutter mean would pass the map check");
endtask

// Aborts. The frame of an aborted run is planned by hand, because only its
// header and counters are known.
localparam logic [31:0] CTRL_ABORT_WRITE = 32'h1 << CTRL_ABORT;
localparam longint ABORT_SETTLE = 20_000;

function automatic frame_rec expect_aborted(lh_scene scene, int num_symbols, int dropped);
  frame_rec f;
  f = new();
  f.seq = next_seq++;
  f.scene = scene;
  f.num_symbols = num_symbols;
  f.range_start = 0;
  f.expect_map = 1'b0;
  f.expect_flags = FLAG_VALID | FLAG_ABORTED | FLAG_HEADERS_ONLY;
  f.expect_dropped = dropped;
  frames.push_back(f);
  return f;
endfunction

// Start a run of one frame on mapper A and return at its marker
task automatic start_run(lh_scene scene, int num_symbols, int last_symbol);  /*verilator no_inline_task*/
  int markers_before;
  reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(num_symbols));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  poll_enable = 1'b1;
  markers_before = marker_count;
  fork
    u_radio.run(scene, 0, last_symbol);
  join_none
  wait (marker_count > markers_before);
  fork
    u_mapper_a.send_frame(scene, 0, num_symbols);
  join_none
endtask

task automatic write_abort();  /*verilator no_inline_task*/
  logic [31:0] value;
  pause_poller();
  reg_write(REG_CTRL, CTRL_ABORT_WRITE);
  $display("cycle %0d: ABORT written", cycle);
  reg_read(REG_CTRL, value);
  if (value[CTRL_ENABLE] || value[CTRL_ABORT]) fail($sformatf("CTRL %h after ABORT", value));
  poll_enable = 1'b1;
endtask

// The aborted frame ends with its header, the block goes idle, and no frame
// starts until the next run
task automatic finish_abort(frame_rec aborted);  /*verilator no_inline_task*/
  wait (!u_radio.busy);
  wait_status(STATUS_IDLE_BIT, STATUS_IDLE_BIT, DRAIN_LIMIT, "STATUS.IDLE after ABORT");
  repeat (ABORT_SETTLE) if (!aborted.checked) @(posedge clk);
  if (!aborted.checked) fail($sformatf("frame %0d: no final header after ABORT", aborted.seq));
endtask

task automatic stop_mapper();  /*verilator no_inline_task*/
  u_mapper_a.stop = 1'b1;
  wait (!u_mapper_a.busy);
  u_mapper_a.stop = 1'b0;
  u_mapper_a.late_cycles = -2740;
  u_mapper_a.stall_percent = 20;
  u_mapper_a.stall_cap = -1;
endtask

// ABORT while the framer is idle: first with ENABLE set and no marker yet, so
// a later marker starts nothing, then after a frame whose last two symbols
// wait for references that come only after the ABORT. Those two are dropped
// in a header that is not flagged ABORTED, and their references are discarded.
task automatic test_abort_idle();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  logic [31:0] value;
  longint last_sample;

  start_block();
  scene = standard_scene(31);
  reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  repeat (200) @(posedge clk);
  write_abort();
  u_radio.run(scene, 0, 3);
  reg_read(REG_STATUS, value);
  if (value[STATUS_RUNNING])
    fail($sformatf("framer runs after ABORT and a marker, STATUS %h", value));
  reg_read(REG_SYM_FRAMED, value);
  if (value != 0) fail($sformatf("%0d symbols framed after ABORT and a marker", value));
  check_counters(0, 0, 0, 0);

  // Frame 0 stalls on its last two references
  scene = standard_scene(32);
  u_mapper_a.hold_from = M - 2;
  u_mapper_a.hold = 1'b1;
  model_drops = '{M - 2, M - 1};
  fork
    run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
    begin
      wait (frames.size() > 0 && frames[0].marker_cycle >= 0);
      last_sample = first_useful_sample(scene, M - 1) + FFT_N - 1;
      wait_sample(last_sample);
      repeat (6000) @(posedge clk);
      reg_read(REG_STATUS, value);
      $display("cycle %0d: frame 0 waits for two references, STATUS %h", cycle, value);
      if (value[STATUS_RUNNING] || value[STATUS_IDLE] || value[STATUS_CTX_LIVE_LSB+:NUM_CTX] == 0)
        fail($sformatf("STATUS %h with the framer idle and frame 0 waiting", value));
      write_abort();
      u_mapper_a.hold = 1'b0;
    end
  join
  model_drops.delete();
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(M, 2, 0, 0);

  // A clean frame
  u_mapper_a.hold_from = -1;
  run_frames(standard_scene(33), '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(2 * M, 2, 0, 0);
endtask

// ABORT in the cycle a second frame would start. With no gaps and no skew the
// radio delivers one joined beat every five clocks, so we know the cycle in
// which the beat holding that frame's first sample is accepted. The frame
// before completes without the ABORTED flag. Whether its last symbols, which
// still wait for their transforms, are dropped is not fixed by the table, so
// we take the count from its header and drop the last ones in the model.
task automatic abort_next_frame(int unsigned seed, int marker_offset, inout int dropped_total,
                                input int delta = 0);  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  lh_radio_synth synth;
  frame_rec f;
  frame_rec cut;
  longint start_sample;
  longint target;
  int dropped;
  int markers_before;
  logic [127:0] word;

  scene = standard_scene(seed);
  scene.marker_offset = marker_offset;
  synth = new(scene);
  f = plan_frame(scene, synth, next_seq, 0, M, 0, 1'b0);
  f.any_dropped = 1'b1;
  f.compare_cells = 1'b0;
  frames.push_back(f);
  next_seq++;
  cut = null;
  if (delta > 0) cut = expect_aborted(scene, M, 0);

  reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  poll_enable = 1'b1;
  markers_before = marker_count;
  fork
    u_radio.run(scene, 0, M - 1);
    begin
      wait (marker_count > markers_before);
      f.marker_cycle = last_marker_cycle;
      u_mapper_a.send_frame(scene, 0, M);
    end
    begin
      wait (marker_count > markers_before);
      wait_sample(0);
      start_sample = longint'(scene.marker_offset) + scene.symbol_start(M);
      target = joined_cycle[0] + 5 * (start_sample / 2);
      wait_sample(start_sample - 4000);
      pause_poller();

      // The write's access phase is sampled three edges after the call
      while (cycle < target - 3 + delta) @(posedge clk);
      reg_write(REG_CTRL, CTRL_ABORT_WRITE);
      wait_sample(start_sample);

      // The write task returns on the edge the port monitor records, so the
      // monitor is read an edge later
      @(posedge clk);
      $display("cycle %0d: ABORT written, first sample of the next frame accepted in cycle %0d",
               abort_write_cycle, sample_cycle(start_sample));
      if (abort_write_cycle != sample_cycle(start_sample) + delta)
        fail($sformatf(
             "ABORT landed %0d cycles after the frame start instead of %0d, so the case is not covered",
             abort_write_cycle - sample_cycle(
                 start_sample
             ),
             delta
             ));
      poll_enable = 1'b1;
    end
  join
  wait_status(STATUS_IDLE_BIT, STATUS_IDLE_BIT, DRAIN_LIMIT, "STATUS.IDLE after ABORT");
  repeat (ABORT_SETTLE) if (!f.checked || (cut != null && !cut.checked)) @(posedge clk);
  if (cut != null && !cut.checked)
    fail($sformatf("frame %0d, started before the ABORT, has no final header", cut.seq));
  if (!f.checked || f.ctx < 0) begin
    fail($sformatf("frame %0d has no final header", f.seq));
    return;
  end

  // The cut-off frame took no sequence number. The frame before is checked
  // with the drops its header reports, if it has a map at all.
  dropped = f.header_dropped;
  dropped_total += dropped;
  $display("frame %0d header reports %0d dropped symbols", f.seq, dropped);
  word = u_mem.peek(64'(map_header_addr(f.ctx) + 40'h10));
  if (dropped < 0 || dropped > 2)
    fail($sformatf(
         "frame %0d dropped %0d symbols, only the two in the buffers can wait", f.seq, dropped));
  else if (word[31:0] == FLAG_VALID) begin
    for (int m = M - dropped; m < M; m++) f.tlm.drop_symbol(m);
    f.tlm.finish_frame();
    check_map(f, f.ctx);
  end
endtask

// First with the frame boundary between two beats, then inside one beat, so
// that the last sample of the frame before comes in the cycle of the ABORT
task automatic test_abort_start();  /*verilator no_inline_task*/
  localparam int M = 128;
  int dropped;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  dropped = 0;
  abort_next_frame(35, MARKER_OFFSET - 1, dropped);
  check_counters(M, dropped, 0, 0);
  abort_next_frame(36, MARKER_OFFSET, dropped);
  check_counters(2 * M, dropped, 0, 0);

  // A clean frame
  u_radio.gap_percent = 20;
  u_radio.skew = '{0, 3, 7, 1};
  run_frames(standard_scene(37), '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(3 * M, dropped, 0, 0);
endtask

// ABORT in each cycle from two before to two after the port cycle of the beat
// that holds a frame's first sample, with the boundary between two beats, so
// the frame before ends five cycles earlier and completes every time. Up to
// that beat the frame does not start, and from the cycle after it the frame
// starts and ends at once with headers only.
task automatic test_abort_start_window();  /*verilator no_inline_task*/
  localparam int M = 128;
  int dropped;
  int framed;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  dropped = 0;
  framed = 0;
  for (int delta = -2; delta <= 2; delta++) begin
    $display("cycle %0d: ABORT %0d cycles from the frame start", cycle, delta);
    abort_next_frame(60 + delta, MARKER_OFFSET - 1, dropped, delta);
    framed += M;
    check_counters(framed, dropped, 0, 0);
  end

  // A clean frame
  u_radio.gap_percent = 20;
  u_radio.skew = '{0, 3, 7, 1};
  run_frames(standard_scene(63), '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(framed + M, dropped, 0, 0);
endtask

// ABORT in the middle of symbol 45 while it is written to its buffer. Symbol
// 44 has started its transforms, so 45 is the only drop, and the staging
// group of symbols 40 to 47 is closed half full. The next run restarts while
// the first mapper still sends the aborted frame's references.
task automatic test_abort_bank();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int CUT = 45;
  lh_scene  scene;
  frame_rec aborted;

  start_block();
  scene   = standard_scene(39);
  aborted = expect_aborted(scene, M, 1);
  start_run(scene, M, CUT + 5);
  wait_sample(first_useful_sample(scene, CUT) + FFT_N / 2);
  write_abort();
  finish_abort(aborted);
  check_counters(CUT + 1, 1, 0, 0);

  if (!u_mapper_a.busy) fail("mapper finished before the restart, so the case is not covered");
  run_frames(standard_scene(41), '{M}, '{0}, 1'b0, 1'b1, 8000);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(CUT + 1 + M, 1, 0, 0);
endtask

// Nominal cycle of a symbol's first useful sample is within a window of now
function automatic bit near_symbol_start(lh_scene scene, int last_symbol, longint window);
  longint nominal;
  for (int s = 0; s <= last_symbol; s++) begin
    nominal = joined_cycle[0] + 5 * (first_useful_sample(scene, s) / 2);
    if (nominal > cycle - window && nominal < cycle + window) return 1'b1;
  end
  return 1'b0;
endfunction

// ABORT while dropped symbols pass. The reference runs three symbols late, so
// symbols 2, 3 and 4 find both buffers full. The first ABORT comes in symbol 3,
// with two dropped symbols queued behind symbol 0, which still waits for its
// reference: all four framed symbols are dropped. The second comes once symbol
// 1 has started its transforms and SYM_DROPPED has counted the first dropped
// symbol, so the others are still on their way. Symbols 0 and 1 are done, and
// every other symbol framed before the ABORT is dropped. Each ABORT is followed
// by a clean frame.
task automatic test_abort_tokens();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int LAST_SYMBOL = 12;
  localparam longint LATE = 3 * 2740;
  localparam int STALL_CAP = 200;
  localparam longint POLL_LIMIT = 40_000;
  lh_scene scene;
  frame_rec aborted;
  int drops[$];
  int framed;
  longint since;
  longint first;
  logic [31:0] dropped_before;
  logic [31:0] value;

  start_block();
  scene = standard_scene(43);
  if (!predict_late_drops(scene, 7, LATE, STALL_CAP, drops) || drops.size() != 3 || drops[0] != 2)
    fail("the buffering rules do not give drops of symbols 2 to 4");

  // Dropped symbols queued
  aborted = expect_aborted(scene, M, 4);
  u_mapper_a.late_cycles = LATE;
  u_mapper_a.stall_cap = STALL_CAP;
  start_run(scene, M, 8);
  wait_sample(first_useful_sample(scene, 3) + FFT_N / 2);
  if (ref_first_cycle.size() != 0)
    fail("a reference came before the ABORT, so the case is not covered");
  write_abort();
  finish_abort(aborted);
  check_counters(4, 4, 0, 0);
  stop_mapper();
  run_frames(standard_scene(45), '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(4 + M, 4, 0, 0);

  // Dropped symbols passing
  scene = standard_scene(47);
  aborted = expect_aborted(scene, M, 0);
  u_mapper_a.late_cycles = LATE;
  u_mapper_a.stall_cap = STALL_CAP;
  reg_read(REG_SYM_DROPPED, dropped_before);
  start_run(scene, M, LAST_SYMBOL);
  while (ref_last_cycle.size() < 2) @(posedge clk);
  repeat (READ_SLACK + 100) @(posedge clk);
  pause_poller();
  since = cycle;
  do begin
    reg_read(REG_SYM_DROPPED, value);
    if (cycle - since > POLL_LIMIT) begin
      fail("SYM_DROPPED did not move after symbol 1 had its reference");
      break;
    end
  end while (value == dropped_before);
  while (near_symbol_start(scene, LAST_SYMBOL, 100)) @(posedge clk);
  write_abort();

  // Framed symbols by their first useful sample at the ports
  framed = 0;
  for (int s = 0; s <= LAST_SYMBOL; s++) begin
    first = sample_cycle(first_useful_sample(scene, s));
    if (first >= 0 && first < abort_write_cycle) framed++;
    if (first >= 0 && first - abort_write_cycle <= 16 && abort_write_cycle - first <= 16)
      fail($sformatf("ABORT within 16 cycles of symbol %0d, so its outcome is open", s));
  end
  aborted.expect_dropped = framed - 2;
  $display("%0d dropped symbols counted at the ABORT, %0d symbols framed", value - dropped_before,
           framed);
  finish_abort(aborted);
  check_counters(4 + M + framed, 4 + framed - 2, 0, 0);
  run_frames(standard_scene(49), '{M}, '{0}, 1'b0, 1'b1, 8000);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(4 + 2 * M + framed, 4 + framed - 2, 0, 0);
endtask
