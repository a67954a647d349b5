// ENABLE cleared by a CTRL write around a frame start

localparam logic [31:0] CTRL_STOP = 32'h0;
localparam longint START_STATUS_AT = 50;
localparam longint START_SEQ_AT = 60;
localparam longint IDLE_CHECK_DELAY = 1000;
localparam int HEADER_SETTLE = 20_000;
localparam int START_TAIL_SYMBOLS = 2;
localparam int START_FIRST_OFFSET = 401;

// Access cycle of the last CTRL write that left ENABLE clear
longint enable_clear_cycle = -1;

always @(posedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL &&
      !apb_pwdata[CTRL_ENABLE])
    enable_clear_cycle = cycle;
end

function automatic int live_count(logic [31:0] status);
  int count;
  count = 0;
  for (int k = 0; k < NUM_CTX; k++) if (status[STATUS_CTX_LIVE_LSB+k]) count++;
  return count;
endfunction

// One run on a block fresh from reset, with CTRL = 0 written in T + delta of
// the probed frame: frame 1 of the run when mid_run is set, else the first
// frame, whose T is the beat that holds sample MARKER_OFFSET. From T on the
// probed frame starts and completes, before T it does not start, and either
// way the framer goes idle after the last frame that started while the radio
// still streams two more symbols. The models of the frames in plan are
// shared by every case, and only the probed frame is compared cell by cell.
task automatic enable_clear_case(lh_scene scene, frame_rec plan[$], int skew[NUM_CH],
                                 int marker_offset, bit mid_run, longint delta,
                                 inout int failed_cases);  /*verilator no_inline_task*/
  localparam int M = 128;
  frame_rec run[$];
  frame_rec extra;
  int probed;
  int started;
  int framed;
  int errors_before;
  longint start_sample;
  longint end_sample;
  longint t_pred;
  longint t_seen;
  longint done;
  logic [31:0] status;
  logic [31:0] seq;
  logic slverr;
  bit pending;
  string frame_text;
  string start_text;
  string what;

  errors_before = errors;
  probed = mid_run ? 1 : 0;
  started = delta < 0 ? probed : probed + 1;
  frame_text = "the first frame of a run";
  if (mid_run) frame_text = "frame 1 of a run";
  start_text = "the probed frame starts";
  if (delta < 0) start_text = "the probed frame does not start";
  what = $sformatf("%s, CTRL = 0 in %s of %s", skew_text(skew), offset_text(delta), frame_text);
  $display("cycle %0d: case %s", cycle, what);

  // Block fresh from reset
  start_block();
  frames.delete();
  next_seq = 0;
  u_radio.gap_percent = 0;
  u_radio.skew = skew;
  scene.marker_offset = marker_offset;
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(M));

  for (int k = 0; k < started; k++) begin
    frame_rec source;
    frame_rec f;
    source = plan[k];
    f = new source;
    f.seq = next_seq++;
    f.compare_cells = k == probed;
    frames.push_back(f);
    run.push_back(f);
  end

  probe_start(scene, CTRL_RUN_COMMIT, started * M + START_TAIL_SYMBOLS - 1, 0, run);
  fork
    begin
      int count;
      count = started;
      for (int k = 0; k < count; k++) u_mapper_a.send_frame(scene, k * M, M);
    end
  join_none

  // CTRL = 0 in T + delta, then STATUS and FRAME_SEQ once the start is decided
  start_sample = longint'(marker_offset) + scene.symbol_start(probed * M);
  t_pred = predict_ch0(start_sample);
  while (cycle < t_pred - 3000) @(posedge clk);
  pause_poller();
  apb_write_at(REG_CTRL, CTRL_STOP, t_pred + delta, done, slverr);
  apb_read_at(REG_STATUS, t_pred + START_STATUS_AT, status, done, slverr);
  apb_read_at(REG_FRAME_SEQ, t_pred + START_SEQ_AT, seq, done, slverr);
  poll_enable = 1'b1;
  wait_ch0_sample(start_sample);
  @(posedge clk);
  t_seen = ch0_cycle[ch0_sample_beat(start_sample)];
  $display(
      "cycle %0d: %s: T = cycle %0d, CTRL = 0 in cycle %0d, STATUS %h in %s, FRAME_SEQ %0d in %s",
      cycle, what, t_seen, enable_clear_cycle, status, offset_text(START_STATUS_AT), seq,
      offset_text(START_SEQ_AT));
  if (enable_clear_cycle != t_seen + delta || t_seen != t_pred)
    fail($sformatf(
         "%s: CTRL = 0 landed in %s, so the case is not covered",
         what,
         offset_text(
             enable_clear_cycle - t_seen
         )
         ));
  if (slverr) fail($sformatf("%s: CTRL write got PSLVERR", what));
  if (live_count(status) != started)
    fail($sformatf(
         "%s (T = cycle %0d): expected %0d live contexts in %s (%s), seen STATUS %h",
         what,
         t_seen,
         started,
         offset_text(
             START_STATUS_AT
         ),
         start_text,
         status
         ));
  if (started > 0 && seq != 32'(started - 1))
    fail($sformatf(
         "%s (T = cycle %0d): expected FRAME_SEQ %0d in %s, seen %0d",
         what,
         t_seen,
         started - 1,
         offset_text(
             START_SEQ_AT
         ),
         seq
         ));

  // The framer is idle after the last sample of the last frame that started,
  // while the radio still streams the symbols after it
  end_sample = longint'(marker_offset) + scene.symbol_start(started * M);
  if (started > 0) end_sample--;
  wait_sample(end_sample);
  while (cycle < sample_cycle(end_sample) + IDLE_CHECK_DELAY) @(posedge clk);
  reg_read(REG_STATUS, status);
  $display(
      "cycle %0d: %s: last sample of the last started frame on every channel in cycle %0d, STATUS %h",
      cycle, what, sample_cycle(end_sample), status);
  if (!u_radio.busy)
    fail($sformatf("%s: radio done before the idle check, so it proves nothing", what));
  framed = started * M;
  if (status[STATUS_RUNNING]) begin
    fail($sformatf(
         "%s (T = cycle %0d): expected the framer idle %0d cycles after the last sample of frame %0d, seen STATUS %h",
         what,
         t_seen,
         IDLE_CHECK_DELAY,
         started - 1,
         status
         ));

    // The frame that should not run is aborted, so that the case ends
    extra = expect_aborted(scene, M, 0);
    extra.any_dropped = 1'b1;
    framed = -1;
    write_abort();
  end

  // Headers of every frame that started, then the counters
  wait (!u_radio.busy);
  wait_status(STATUS_IDLE_BIT, STATUS_IDLE_BIT, DRAIN_LIMIT, $sformatf("%s: STATUS.IDLE", what));
  repeat (HEADER_SETTLE) begin
    pending = 1'b0;
    foreach (frames[i]) if (!frames[i].checked) pending = 1'b1;
    if (!pending) break;
    @(posedge clk);
  end
  foreach (frames[i])
    if (!frames[i].checked)
      fail($sformatf(
           "%s: frame %0d expected to complete, seen no final headers by STATUS.IDLE",
           what,
           frames[i].seq
           ));
  if (u_mapper_a.busy) stop_mapper();
  check_counters(framed, 0, 0, 0);

  if (errors != errors_before) failed_cases++;
  if (errors == errors_before) $display("cycle %0d: case %s: passed", cycle, what);
  else $display("cycle %0d: case %s: FAILED", cycle, what);
endtask

// Models of the first frames of a scene, with the channel map on
task automatic plan_start_frames(lh_scene scene, int count,
                                 output frame_rec plan[$]);  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_radio_synth synth;
  model_chan_en = 1'b1;
  cfg_extra |= CFG_CHAN_EN;
  synth = new(scene);
  plan.delete();
  for (int k = 0; k < count; k++) plan.push_back(plan_frame(scene, synth, k, k * M, M, 0, 1'b0));
endtask

function automatic void report_cases(int failed_cases, int cases);
  $display("%0d of %0d cases as specified", cases - failed_cases, cases);
endfunction

// Frame 1 of a run, streams at full rate without skew, CTRL = 0 in T - 1 to
// T + 2 (delta_from to delta_to), one run each
task automatic test_enable_clear_start();  /*verilator no_inline_task*/
  longint delta_from;
  longint delta_to;
  int skew[NUM_CH];
  int failed_cases;
  lh_scene scene;
  frame_rec plan[$];

  if (!$value$plusargs("delta_from=%d", delta_from)) delta_from = -1;
  if (!$value$plusargs("delta_to=%d", delta_to)) delta_to = 2;
  skew  = '{default: 0};
  scene = standard_scene(91);
  plan_start_frames(scene, 2, plan);
  failed_cases = 0;
  for (longint delta = delta_from; delta <= delta_to; delta++)
    enable_clear_case(scene, plan, skew, MARKER_OFFSET, 1'b1, delta, failed_cases);
  report_cases(failed_cases, int'(delta_to - delta_from + 1));
endtask

// The first frame of a run, CTRL = 0 in T - 1 and T without skew, then in T
// and T + 1 with channel 0 six beats ahead of the others
task automatic test_enable_clear_first();  /*verilator no_inline_task*/
  int level[NUM_CH];
  int early[NUM_CH];
  int failed_cases;
  lh_scene scene;
  frame_rec plan[$];

  level = '{default: 0};
  early = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  scene = standard_scene(93);
  plan_start_frames(scene, 1, plan);
  failed_cases = 0;
  enable_clear_case(scene, plan, level, START_FIRST_OFFSET, 1'b0, -1, failed_cases);
  enable_clear_case(scene, plan, level, START_FIRST_OFFSET, 1'b0, 0, failed_cases);
  enable_clear_case(scene, plan, early, START_FIRST_OFFSET, 1'b0, 0, failed_cases);
  enable_clear_case(scene, plan, early, START_FIRST_OFFSET, 1'b0, 1, failed_cases);
  report_cases(failed_cases, 4);
endtask

// Frame 1 of a run with channel 0 six beats ahead of the others, so the
// framer sees the first sample 30 cycles after T, and the frame boundary
// between two beats. CTRL = 0 in T and T + 1.
task automatic test_enable_clear_skew();  /*verilator no_inline_task*/
  int early[NUM_CH];
  int failed_cases;
  lh_scene scene;
  frame_rec plan[$];

  early = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  scene = standard_scene(95);
  plan_start_frames(scene, 2, plan);
  failed_cases = 0;
  enable_clear_case(scene, plan, early, MARKER_OFFSET - 1, 1'b1, 0, failed_cases);
  enable_clear_case(scene, plan, early, MARKER_OFFSET - 1, 1'b1, 1, failed_cases);
  report_cases(failed_cases, 2);
endtask
