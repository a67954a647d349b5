// Probes of the drop, commit, abort and reset rules at points the other tests
// leave out

// A count due within six cycles of its event shows in a read whose access
// cycle is the seventh after the event, and o_irq follows a cycle later
localparam longint PROBE_READ_AT = 7;
localparam longint PROBE_IRQ_AT = 8;

// Six beats at full rate: one channel that far ahead of the others is within
// the seven beats the receive ports take without dropping o_rx_tready
localparam int PROBE_SKEW = 30;

localparam logic [31:0] CTRL_COMMIT_WRITE = 32'h1 << CTRL_COMMIT;

// The STATUS read and the ABORT after a probed frame start, both before the
// frame's first useful sample on any channel (72 samples of prefix are 180
// cycles, less the skew)
localparam longint PROBE_STATUS_AT = 50;
localparam longint PROBE_ABORT_AT = 100;

// Receive beats offered and not taken, outside reset
longint rx_refused = 0;

always @(posedge clk) begin
  if (rst_n) for (int c = 0; c < NUM_CH; c++) if (rx_tvalid[c] && !rx_tready[c]) rx_refused++;
end

// First cycle with o_irq high since the watch was armed
bit irq_watch = 1'b0;
longint irq_rise = -1;

always @(posedge clk) begin
  if (rst_n && irq_watch && irq && irq_rise < 0) irq_rise = cycle;
end

task automatic arm_irq_watch();  /*verilator no_inline_task*/
  reg_write(REG_IRQ_STATUS, IRQ_SYM_DROPPED_BIT);
  repeat (3) @(posedge clk);
  if (irq) fail("o_irq still high after IRQ_STATUS.SYM_DROPPED was cleared");
  irq_rise  = -1;
  irq_watch = 1'b1;
endtask

task automatic check_irq_by(longint due, string what);  /*verilator no_inline_task*/
  while (cycle <= due) @(posedge clk);
  if (irq_rise < 0 || irq_rise > due)
    fail($sformatf(
         "%s: expected o_irq high by cycle %0d (SYM_DROPPED raised within six cycles), seen %s",
         what,
         due,
         irq_rise < 0 ? "low throughout" : $sformatf("high from cycle %0d", irq_rise)
         ));
  irq_watch = 1'b0;
endtask

// One APB read driven on the port with its access phase in a given cycle
task automatic apb_read_at(logic [APB_ADDR_W-1:0] addr, longint access_cycle,
                           output logic [31:0] data, output longint done_cycle,
                           output logic slverr);  /*verilator no_inline_task*/
  apb_transfer_at(1'b0, addr, '0, access_cycle, data, done_cycle, slverr);
  if (done_cycle >= 0 && done_cycle != access_cycle)
    fail($sformatf(
         "read %h ended in cycle %0d instead of %0d, so the case is not covered",
         addr,
         done_cycle,
         access_cycle
         ));
  if (slverr) fail($sformatf("read %h: PSLVERR", addr));
endtask

// Start a run on mapper A with the configuration as it stands and return one
// edge after the marker beat, with the given frames watched at the ports
task automatic probe_start(lh_scene scene, logic [31:0] ctrl_value, int last_symbol,
                           int ref_symbols, frame_rec watch[$]);  /*verilator no_inline_task*/
  int markers_before;
  int beats_before;
  reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
  reg_write(REG_CTRL, ctrl_value);
  poll_enable = 1'b1;
  markers_before = marker_count;
  beats_before = marker_beats_seen;
  fork
    u_radio.run(scene, 0, last_symbol);
  join_none
  wait (marker_count > markers_before);
  foreach (watch[i]) watch[i].marker_cycle = last_marker_cycle;
  if (ref_symbols > 0)
    fork
      u_mapper_a.send_frame(scene, 0, ref_symbols);
    join_none
  wait (marker_beats_seen > beats_before);
  @(posedge clk);
  if (watch.size() > 0) watch_last_samples(watch);
endtask

// Cycle in which channel 0 accepts the beat that holds a sample of the run,
// with no gaps: one beat every five cycles from the marker beat
function automatic longint predict_ch0(longint sample);
  return ch0_cycle[marker_beat] + 5 * (ch0_sample_beat(sample) - marker_beat);
endfunction

function automatic string skew_text(int skew[NUM_CH]);
  return $sformatf("skew %0d %0d %0d %0d cycles", skew[0], skew[1], skew[2], skew[3]);
endfunction

function automatic bit ch0_ahead(int skew[NUM_CH]);
  for (int c = 1; c < NUM_CH; c++) if (skew[c] > skew[0]) return 1'b1;
  return 1'b0;
endfunction

// References withheld from symbol 0 on, so symbols 0 and 1 wait in the two
// symbol buffers and every later symbol finds both full at its first useful
// sample. Each of those drops must be counted in SYM_DROPPED, and raise the
// interrupt, within six cycles of that sample. With skewed streams we take
// the cycle in which the last channel accepts the beat that holds the sample,
// the latest reading of "accepted", and also show the count six cycles after
// channel 0's beat when channel 0 is ahead. An ABORT in the middle of the
// last symbol then drops symbols 0 and 1, again within six cycles.
task automatic drop_skew_run(int unsigned seed, int skew[NUM_CH], int last_drop,
                             inout int framed, inout int dropped);  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam longint ABORT_LEAD = 1000;
  lh_scene scene;
  frame_rec aborted;
  frame_rec none[$];
  longint sample;
  longint ev0;
  longint evall;
  longint done;
  longint abort_at;
  logic [31:0] value;
  logic [31:0] ctrl;
  logic slverr;
  string what;

  scene = standard_scene(seed);
  u_radio.skew = skew;
  aborted = expect_aborted(scene, M, last_drop + 1);
  u_mapper_a.hold_from = 0;
  u_mapper_a.hold = 1'b1;
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  probe_start(scene, CTRL_RUN_COMMIT, last_drop + 3, M, none);
  pause_poller();
  $display("cycle %0d: run with %s, references withheld", cycle, skew_text(skew));

  for (int s = 2; s <= last_drop; s++) begin
    sample = first_useful_sample(scene, s);
    what = $sformatf("%s, symbol %0d finds both buffers full", skew_text(skew), s);
    arm_irq_watch();
    reg_read(REG_SYM_DROPPED, value);
    if (value != 32'(dropped + s - 2))
      fail($sformatf(
           "%s: before its first useful sample expected SYM_DROPPED %0d, seen %0d",
           what,
           dropped + s - 2,
           value
           ));

    while (longint'(ch0_cycle.size()) <= ch0_sample_beat(sample)) @(posedge clk);
    ev0 = ch0_cycle[ch0_sample_beat(sample)];
    if (ch0_ahead(skew)) begin
      apb_read_at(REG_SYM_DROPPED, ev0 + PROBE_READ_AT, value, done, slverr);
      $display("%s: SYM_DROPPED %0d in cycle %0d, seven after channel 0's beat", what, value,
               done);
    end
    wait_sample(sample);
    evall = sample_cycle(sample);
    apb_read_at(REG_SYM_DROPPED, evall + PROBE_READ_AT, value, done, slverr);
    $display(
        "%s: first useful sample on channel 0 in cycle %0d, on every channel in cycle %0d, SYM_DROPPED %0d in cycle %0d",
        what, ev0, evall, value, done);
    if (value != 32'(dropped + s - 1))
      fail($sformatf(
           "%s (first useful sample on every channel in cycle %0d): expected SYM_DROPPED %0d in cycle %0d, seen %0d",
           what,
           evall,
           dropped + s - 1,
           evall + PROBE_READ_AT,
           value
           ));
    check_irq_by(evall + PROBE_IRQ_AT, what);
  end

  // ABORT in the middle of the last dropped symbol, far from any symbol start
  abort_at = evall + ABORT_LEAD;
  what = $sformatf("%s, ABORT with symbols 0 and 1 waiting", skew_text(skew));
  arm_irq_watch();
  apb_write_at(REG_CTRL, CTRL_ABORT_WRITE, abort_at, done, slverr);
  apb_read_at(REG_SYM_DROPPED, abort_at + PROBE_READ_AT, value, done, slverr);
  $display("cycle %0d: %s in cycle %0d, SYM_DROPPED %0d in cycle %0d", cycle, what,
           abort_write_cycle, value, done);
  if (abort_write_cycle != abort_at)
    fail($sformatf("ABORT landed in cycle %0d instead of %0d", abort_write_cycle, abort_at));
  if (value != 32'(dropped + last_drop + 1))
    fail($sformatf(
         "%s (cycle %0d): expected SYM_DROPPED %0d in cycle %0d, seen %0d",
         what,
         abort_write_cycle,
         dropped + last_drop + 1,
         abort_at + PROBE_READ_AT,
         value
         ));
  check_irq_by(abort_at + PROBE_IRQ_AT, what);
  reg_read(REG_CTRL, ctrl);
  if (ctrl[CTRL_ENABLE]) fail($sformatf("CTRL %h after ABORT", ctrl));

  framed += last_drop + 1;
  dropped += last_drop + 1;
  finish_abort(aborted);
  stop_mapper();
  u_mapper_a.hold_from = -1;
  u_mapper_a.hold = 1'b0;
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(framed, dropped, 0, 0);
endtask

task automatic test_drop_skew();  /*verilator no_inline_task*/
  localparam int LAST_DROP = 6;
  int skew[NUM_CH];
  int framed;
  int dropped;

  start_block();
  u_radio.gap_percent = 0;
  reg_write(REG_IRQ_ENABLE, IRQ_SYM_DROPPED_BIT);
  rx_refused = 0;
  framed = 0;
  dropped = 0;

  // Channel 0 six beats ahead of the others, then six beats behind them
  skew = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  drop_skew_run(71, skew, LAST_DROP, framed, dropped);
  skew = '{PROBE_SKEW, 0, PROBE_SKEW / 3, 2 * PROBE_SKEW / 3};
  drop_skew_run(72, skew, LAST_DROP, framed, dropped);
  if (rx_refused != 0)
    fail($sformatf(
         "channels at most six beats apart: expected o_rx_tready high for every beat offered, seen %0d refusals",
         rx_refused
         ));

  // Small skews with random gaps in every stream
  u_radio.gap_percent = 20;
  skew = '{0, 3, 7, 1};
  drop_skew_run(73, skew, LAST_DROP, framed, dropped);
endtask

// CTRL.COMMIT and STATUS.COMMIT_PENDING both as expected, and ENABLE as given
task automatic check_pending(bit expected, int enable, string what);  /*verilator no_inline_task*/
  logic [31:0] ctrl;
  logic [31:0] status;
  reg_read(REG_CTRL, ctrl);
  reg_read(REG_STATUS, status);
  if (ctrl[CTRL_COMMIT] != expected || status[STATUS_COMMIT_PENDING] != expected)
    fail($sformatf(
         "%s: expected CTRL.COMMIT and STATUS.COMMIT_PENDING %0b, seen CTRL %h STATUS %h",
         what,
         expected,
         ctrl,
         status
         ));
  if (enable >= 0 && ctrl[CTRL_ENABLE] != enable[0])
    fail($sformatf("%s: expected CTRL.ENABLE %0b, seen CTRL %h", what, enable[0], ctrl));
endtask

function automatic void check_rows(lh_scene scene, int values[$]);
  foreach (values[i])
    for (int p = 0; p < NUM_TARGETS; p++)
      if (scene.expected_row(p, values[i]) < 2 || scene.expected_row(p, values[i]) > RANGE_BINS - 3)
        fail($sformatf("reflector %0d outside the kept bins from bin %0d", p, values[i]));
endfunction

// A commit is applied only at a frame start, and an ABORT does not withdraw
// it (Registers; CTRL.COMMIT reads 1 until the shadow configuration is
// applied at a frame start). Each case writes a new RANGE_START into the
// shadow before the next run, where it joins the pending commit, so the
// next frame shows whether the commit was still pending (that value), had
// been applied at the cancelled start (the value before it) or was lost
// (the committed one). Runs after the first are started with ENABLE alone.
//  A: COMMIT pending during frame 0 and ABORT in cycle T of frame 1. Frame 1
//     does not start, so the commit stays pending. Frame 0 completes with at
//     least its last symbol dropped, and those drops, decided by the ABORT,
//     are counted within six cycles of it.
//  B: COMMIT and ABORT in one CTRL write in the middle of a frame.
//  C: COMMIT with ENABLE cleared by the same write in the middle of a frame,
//     which completes with the old value and an exact map.
//  D: the frame of the next run takes the value written last.
task automatic test_commit_abort();  /*verilator no_inline_task*/
  localparam int M = 128;
  int values[$] = '{20, 7, 31, 12, 44, 5, 26};
  lh_scene scene;
  lh_radio_synth synth;
  frame_rec fa;
  frame_rec fb;
  frame_rec fc;
  frame_rec fd;
  frame_rec watch[$];
  longint start_sample;
  longint t_pred;
  longint t_seen;
  longint done;
  logic [31:0] value;
  logic [31:0] at_abort;
  logic slverr;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  scene = commit_scene(73);
  check_rows(scene, values);
  synth = new(scene);

  // A
  fa = plan_frame(scene, synth, next_seq, 0, M, values[0], 1'b0);
  next_seq++;
  fa.any_dropped = 1'b1;
  fa.trailing_drops = 1'b1;
  frames.push_back(fa);
  watch.push_back(fa);
  reg_write(REG_RANGE_START, 32'(values[0]));
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  probe_start(scene, CTRL_RUN_COMMIT, M - 1, M, watch);
  wait_ch0_sample(longint'(scene.marker_offset));
  repeat (100) @(posedge clk);
  check_pending(1'b0, 1, "run A, frame 0 started");
  reg_write(REG_RANGE_START, 32'(values[1]));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  check_pending(1'b1, 1, "run A, COMMIT written during frame 0");
  start_sample = longint'(scene.marker_offset) + scene.symbol_start(M);
  t_pred = predict_ch0(start_sample);
  while (cycle < t_pred - 3000) @(posedge clk);
  reg_read(REG_SYM_DROPPED, value);
  if (value != 0) fail($sformatf("run A: %0d symbols dropped before the ABORT", value));
  pause_poller();
  apb_write_at(REG_CTRL, CTRL_ABORT_WRITE, t_pred, done, slverr);
  apb_read_at(REG_SYM_DROPPED, t_pred + PROBE_READ_AT, at_abort, done, slverr);
  wait_ch0_sample(start_sample);
  @(posedge clk);
  t_seen = ch0_cycle[ch0_sample_beat(start_sample)];
  $display("cycle %0d: run A, ABORT in cycle %0d, frame 1 start T = cycle %0d, SYM_DROPPED %0d in %s",
           cycle, abort_write_cycle, t_seen, at_abort, offset_text(PROBE_READ_AT));
  if (abort_write_cycle != t_seen)
    fail($sformatf(
         "run A: ABORT landed in %s instead of T, so the case is not covered",
         offset_text(abort_write_cycle - t_seen)
         ));
  check_pending(1'b1, 0,
                "run A, COMMIT pending and ABORT in T of frame 1, which does not start");
  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  $display("run A: frame 0 header counts %0d dropped symbols", fa.header_dropped);
  if (fa.header_dropped < 1 || fa.header_dropped > 2)
    fail($sformatf(
         "run A, ABORT in T of frame 1: expected frame 0 to count its last symbol, or its last two, as dropped, seen %0d",
         fa.header_dropped
         ));
  if (int'(at_abort) != fa.header_dropped)
    fail($sformatf(
         "run A, ABORT in cycle %0d drops %0d symbols of frame 0: expected SYM_DROPPED %0d in cycle %0d, seen %0d",
         abort_write_cycle,
         fa.header_dropped,
         fa.header_dropped,
         t_pred + PROBE_READ_AT,
         at_abort
         ));
  check_pending(1'b1, 0, "run A, idle after the cancelled frame start");
  reg_write(REG_RANGE_START, 32'(values[2]));

  // B
  fb = expect_aborted(scene, M, 0);
  fb.range_start = values[2];
  fb.any_dropped = 1'b1;
  watch.delete();
  watch.push_back(fb);
  probe_start(scene, CTRL_RUN, 8, M, watch);
  wait_ch0_sample(longint'(scene.marker_offset));
  repeat (100) @(posedge clk);
  check_pending(1'b0, 1, "run B, frame started with the commit pending since run A");
  wait_sample(first_useful_sample(scene, 4) + 500);
  reg_write(REG_RANGE_START, 32'(values[3]));
  pause_poller();
  reg_write(REG_CTRL, CTRL_COMMIT_WRITE | CTRL_ABORT_WRITE);
  @(posedge clk);
  $display("cycle %0d: run B, COMMIT and ABORT written together in cycle %0d", cycle,
           abort_write_cycle);
  check_pending(1'b1, 0, "run B, COMMIT and ABORT in one CTRL write");
  finish_abort(fb);
  stop_mapper();
  check_pending(1'b1, 0, "run B, idle after the ABORT");
  reg_write(REG_RANGE_START, 32'(values[4]));

  // C
  fc = plan_frame(scene, synth, next_seq, 0, M, values[4], 1'b0);
  next_seq++;
  frames.push_back(fc);
  watch.delete();
  watch.push_back(fc);
  probe_start(scene, CTRL_RUN, M - 1, M, watch);
  wait_ch0_sample(longint'(scene.marker_offset));
  repeat (100) @(posedge clk);
  check_pending(1'b0, 1, "run C, frame started with the commit pending since run B");
  wait_sample(first_useful_sample(scene, M / 2) + 500);
  reg_write(REG_RANGE_START, 32'(values[5]));
  reg_write(REG_CTRL, CTRL_COMMIT_WRITE);
  @(posedge clk);
  $display("cycle %0d: run C, COMMIT with ENABLE clear written in cycle %0d", cycle,
           commit_write_cycle);
  check_pending(1'b1, 0, "run C, COMMIT with ENABLE cleared by the same write");
  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  reg_read(REG_STATUS, value);
  if (value[STATUS_RUNNING]) fail($sformatf("run C: STATUS %h after the frame ended", value));
  check_pending(1'b1, 0, "run C, idle after the frame");
  reg_write(REG_RANGE_START, 32'(values[6]));

  // D
  fd = expect_aborted(scene, M, 0);
  fd.range_start = values[6];
  fd.any_dropped = 1'b1;
  watch.delete();
  watch.push_back(fd);
  probe_start(scene, CTRL_RUN, 6, M, watch);
  wait_ch0_sample(longint'(scene.marker_offset));
  repeat (100) @(posedge clk);
  check_pending(1'b0, 1, "run D, frame started with the commit pending since run C");
  wait_sample(first_useful_sample(scene, 2) + 500);
  write_abort();
  finish_abort(fd);
  stop_mapper();
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(-1, -1, 0, 0);
endtask

// One frame start probed with skewed streams: the first frame of a run, or
// the second, whose frame before runs whole and is checked against the model.
// A new RANGE_START is in the shadow and CTRL = ENABLE | COMMIT is written in
// T + delta. STATUS is read in T + 50, and an ABORT in T + 100 ends the
// frame before any of its symbols is framed on any channel, so its header
// shows the RANGE_START it took. Written before T, the frame takes the new
// value. From T on it keeps the committed one, and the commit stays pending
// for the next frame start, which a short run then shows.
task automatic commit_skew_case(lh_scene scene, lh_radio_synth synth, int skew[NUM_CH],
                                bit mid_run, longint delta, int committed, int written,
                                logic [31:0] start_ctrl);  /*verilator no_inline_task*/
  localparam int M = 128;
  frame_rec f0;
  frame_rec f1;
  frame_rec g;
  frame_rec watch[$];
  longint start_sample;
  longint t_pred;
  longint t_seen;
  longint done;
  logic [31:0] status;
  logic slverr;
  string what;

  u_radio.skew = skew;
  what = $sformatf(
      "%s, COMMIT of RANGE_START %0d (committed %0d) in %s of the %s",
      skew_text(skew),
      written,
      committed,
      offset_text(delta),
      mid_run ? "second frame of a run" : "first frame of a run"
  );
  f0 = null;
  if (mid_run) begin
    f0 = plan_frame(scene, synth, next_seq, 0, M, committed, 1'b0);
    next_seq++;
    f0.any_dropped = 1'b1;
    f0.trailing_drops = 1'b1;
    frames.push_back(f0);
    watch.push_back(f0);
  end
  f1 = expect_aborted(scene, M, 0);
  f1.range_start = delta < 0 ? written : committed;
  f1.first_symbol = mid_run ? M : 0;
  watch.push_back(f1);
  if (!mid_run) reg_write(REG_RANGE_START, 32'(written));
  probe_start(scene, start_ctrl, mid_run ? M : 0, mid_run ? M : 0, watch);
  if (mid_run) begin
    wait_sample(first_useful_sample(scene, M / 2));
    reg_write(REG_RANGE_START, 32'(written));
  end
  start_sample = longint'(scene.marker_offset) + scene.symbol_start(f1.first_symbol);
  t_pred = predict_ch0(start_sample);
  pause_poller();
  apb_write_at(REG_CTRL, CTRL_RUN_COMMIT, t_pred + delta, done, slverr);
  apb_read_at(REG_STATUS, t_pred + PROBE_STATUS_AT, status, done, slverr);
  apb_write_at(REG_CTRL, CTRL_ABORT_WRITE, t_pred + PROBE_ABORT_AT, done, slverr);
  wait_ch0_sample(start_sample);
  @(posedge clk);
  t_seen = ch0_cycle[ch0_sample_beat(start_sample)];
  $display("cycle %0d: %s: T = cycle %0d, COMMIT in cycle %0d, STATUS %h in %s", cycle, what,
           t_seen, commit_write_cycle, status, offset_text(PROBE_STATUS_AT));
  if (commit_write_cycle != t_seen + delta || t_seen != t_pred)
    fail($sformatf(
         "%s: COMMIT landed in %s, so the case is not covered",
         what,
         offset_text(
             commit_write_cycle - t_seen
         )
         ));
  if (status[STATUS_COMMIT_PENDING] != (delta >= 0))
    fail($sformatf(
         "%s (T = cycle %0d): expected STATUS.COMMIT_PENDING %0b after the frame start, seen STATUS %h",
         what,
         t_seen,
         delta >= 0,
         status
         ));
  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  if (mid_run && (f0.header_dropped < 0 || f0.header_dropped > 2))
    fail($sformatf(
         "%s: frame before counts %0d dropped symbols, only the two in the buffers can wait",
         what,
         f0.header_dropped
         ));

  // A commit that missed the frame start applies at the next one
  if (delta >= 0) begin
    g = expect_aborted(scene, M, 0);
    g.range_start = written;
    watch.delete();
    watch.push_back(g);
    probe_start(scene, CTRL_RUN, 0, 0, watch);
    start_sample = longint'(scene.marker_offset);
    t_pred = predict_ch0(start_sample);
    pause_poller();
    apb_read_at(REG_STATUS, t_pred + PROBE_STATUS_AT, status, done, slverr);
    apb_write_at(REG_CTRL, CTRL_ABORT_WRITE, t_pred + PROBE_ABORT_AT, done, slverr);
    if (status[STATUS_COMMIT_PENDING])
      fail($sformatf(
           "%s: expected the commit applied at the next frame start, seen STATUS %h after it",
           what,
           status
           ));
    wait (!u_radio.busy);
    wait_frames_checked(DRAIN_LIMIT);
  end
endtask

task automatic test_commit_skew();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int FIRST_OFFSET = 401;
  int values[$] = '{20, 7, 31, 12, 44, 5, 26, 39, 16, 50};
  int early[NUM_CH];
  int late[NUM_CH];
  lh_scene mid_scene;
  lh_scene first_scene;
  lh_radio_synth synth;

  start_block();
  u_radio.gap_percent = 0;
  rx_refused = 0;
  early = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  late = '{PROBE_SKEW, 0, PROBE_SKEW / 3, 2 * PROBE_SKEW / 3};
  mid_scene = commit_scene(75);
  check_rows(mid_scene, values);
  synth = new(mid_scene);
  first_scene = commit_scene(76);
  first_scene.marker_offset = FIRST_OFFSET;

  // Frame boundaries inside a run; the first run commits M and RANGE_START
  reg_write(REG_RANGE_START, 32'(values[0]));
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  commit_skew_case(mid_scene, synth, early, 1'b1, 1, values[0], values[1], CTRL_RUN_COMMIT);
  commit_skew_case(mid_scene, synth, late, 1'b1, -1, values[1], values[2], CTRL_RUN);

  // First frames of runs
  commit_skew_case(first_scene, null, early, 1'b0, -1, values[2], values[3], CTRL_RUN);
  commit_skew_case(first_scene, null, early, 1'b0, 0, values[3], values[4], CTRL_RUN);
  commit_skew_case(first_scene, null, early, 1'b0, 1, values[4], values[5], CTRL_RUN);
  commit_skew_case(first_scene, null, late, 1'b0, -1, values[5], values[6], CTRL_RUN);
  commit_skew_case(first_scene, null, late, 1'b0, 0, values[6], values[7], CTRL_RUN);
  commit_skew_case(first_scene, null, late, 1'b0, 1, values[7], values[8], CTRL_RUN);
  check_counters(-1, -1, 0, 0);
  if (rx_refused != 0)
    fail($sformatf(
         "channels at most six beats apart: expected o_rx_tready high for every beat offered, seen %0d refusals",
         rx_refused
         ));
endtask

// One frame start probed with skewed streams, as for the commit, with an
// ABORT in T + delta (Abort, errors and reset: decided at the ports whatever
// the skew). Up to T the frame does not start and takes no sequence number;
// from T + 1 it starts and ends with headers only and ABORTED. The frame
// before, when there is one, completes, with at least its last symbol
// dropped when the ABORT comes up to T, and the drops are counted within six
// cycles of the ABORT.
task automatic abort_skew_case(lh_scene scene, lh_radio_synth synth, int skew[NUM_CH],
                               bit mid_run, longint delta, logic [31:0] start_ctrl,
                               inout int framed, inout int dropped);  /*verilator no_inline_task*/
  localparam int M = 128;
  frame_rec f0;
  frame_rec f1;
  frame_rec watch[$];
  longint start_sample;
  longint t_pred;
  longint t_seen;
  longint done;
  logic [31:0] value;
  logic [31:0] at_abort;
  logic slverr;
  string what;

  u_radio.skew = skew;
  what = $sformatf(
      "%s, ABORT in %s of the %s",
      skew_text(skew),
      offset_text(delta),
      mid_run ? "second frame of a run" : "first frame of a run"
  );
  f0 = null;
  if (mid_run) begin
    f0 = plan_frame(scene, synth, next_seq, 0, M, 0, 1'b0);
    next_seq++;
    f0.any_dropped = 1'b1;
    f0.trailing_drops = 1'b1;
    frames.push_back(f0);
    watch.push_back(f0);
  end
  if (delta > 0) begin
    f1 = expect_aborted(scene, M, 0);
    f1.first_symbol = mid_run ? M : 0;
    watch.push_back(f1);
  end
  probe_start(scene, start_ctrl, mid_run ? M : 0, mid_run ? M : 0, watch);
  start_sample = longint'(scene.marker_offset) + scene.symbol_start(mid_run ? M : 0);
  t_pred = predict_ch0(start_sample);
  if (mid_run) begin
    while (cycle < t_pred - 3000) @(posedge clk);
    reg_read(REG_SYM_DROPPED, value);
    if (value != 32'(dropped))
      fail($sformatf("%s: %0d symbols dropped before the ABORT", what, value - 32'(dropped)));
  end
  pause_poller();
  apb_write_at(REG_CTRL, CTRL_ABORT_WRITE, t_pred + delta, done, slverr);
  apb_read_at(REG_SYM_DROPPED, t_pred + delta + PROBE_READ_AT, at_abort, done, slverr);
  wait_ch0_sample(start_sample);
  @(posedge clk);
  t_seen = ch0_cycle[ch0_sample_beat(start_sample)];
  $display("cycle %0d: %s: T = cycle %0d, ABORT in cycle %0d, SYM_DROPPED %0d in %s", cycle,
           what, t_seen, abort_write_cycle, at_abort, offset_text(delta + PROBE_READ_AT));
  if (abort_write_cycle != t_seen + delta || t_seen != t_pred)
    fail($sformatf(
         "%s: ABORT landed in %s, so the case is not covered",
         what,
         offset_text(
             abort_write_cycle - t_seen
         )
         ));
  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  reg_read(REG_STATUS, value);
  if (value[STATUS_RUNNING]) fail($sformatf("%s: STATUS %h after the ABORT", what, value));
  if (mid_run) begin
    framed += M;
    $display("%s: frame before counts %0d dropped symbols", what, f0.header_dropped);
    if (f0.header_dropped < (delta <= 0 ? 1 : 0) || f0.header_dropped > 2)
      fail($sformatf(
           "%s: expected the frame before to count %s dropped symbols, seen %0d",
           what,
           delta <= 0 ? "1 or 2 (at least its last)" : "0 to 2",
           f0.header_dropped
           ));
    if (int'(at_abort) != dropped + f0.header_dropped)
      fail($sformatf(
           "%s (cycle %0d) drops %0d symbols of the frame before: expected SYM_DROPPED %0d in cycle %0d, seen %0d",
           what,
           abort_write_cycle,
           f0.header_dropped,
           dropped + f0.header_dropped,
           t_pred + delta + PROBE_READ_AT,
           at_abort
           ));
    dropped += f0.header_dropped;
  end
  check_counters(framed, dropped, 0, 0);
endtask

task automatic test_abort_skew();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int FIRST_OFFSET = 401;
  int early[NUM_CH];
  int late[NUM_CH];
  int framed;
  int dropped;
  lh_scene first_scene;
  lh_scene scene_a;
  lh_scene scene_b;
  lh_radio_synth synth_a;
  lh_radio_synth synth_b;

  start_block();
  u_radio.gap_percent = 0;
  rx_refused = 0;
  framed = 0;
  dropped = 0;
  early = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  late = '{PROBE_SKEW, 0, PROBE_SKEW / 3, 2 * PROBE_SKEW / 3};
  first_scene = standard_scene(77);
  first_scene.marker_offset = FIRST_OFFSET;

  // First frames of runs; the first run commits M
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  abort_skew_case(first_scene, null, early, 1'b0, 1, CTRL_RUN_COMMIT, framed, dropped);
  abort_skew_case(first_scene, null, early, 1'b0, 0, CTRL_RUN, framed, dropped);
  abort_skew_case(first_scene, null, early, 1'b0, -1, CTRL_RUN, framed, dropped);
  abort_skew_case(first_scene, null, late, 1'b0, 1, CTRL_RUN, framed, dropped);
  abort_skew_case(first_scene, null, late, 1'b0, 0, CTRL_RUN, framed, dropped);
  abort_skew_case(first_scene, null, late, 1'b0, -1, CTRL_RUN, framed, dropped);

  // Frame boundaries inside a run: inside a beat (T = E) with channel 0
  // ahead, and between two beats (T = E + 5) with channel 0 behind
  scene_a = standard_scene(78);
  synth_a = new(scene_a);
  abort_skew_case(scene_a, synth_a, early, 1'b1, 1, CTRL_RUN, framed, dropped);
  scene_b = standard_scene(79);
  scene_b.marker_offset = MARKER_OFFSET - 1;
  synth_b = new(scene_b);
  abort_skew_case(scene_b, synth_b, late, 1'b1, 0, CTRL_RUN, framed, dropped);
  if (rx_refused != 0)
    fail($sformatf(
         "channels at most six beats apart: expected o_rx_tready high for every beat offered, seen %0d refusals",
         rx_refused
         ));
endtask

// APB transfers that meet a reset and end with PSLVERR, writes with their
// setup phase and access cycles in reset, a CTRL write cut by reset, and a
// run setting written while the framer runs: refused as such, but cut by a
// reset it completes as a new transfer after it, with the framer idle, so it
// is taken (Abort, errors and reset; Refused writes).
localparam logic [APB_ADDR_W-1:0] PROBE_UNMAPPED = 12'h3F0;

task automatic test_apb_reset_err();  /*verilator no_inline_task*/
  localparam int RUN_OFFSET = 8001;
  lh_scene scene;
  logic [31:0] value;
  int markers_before;

  reset_block(20);
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};

  // PSLVERR: a refused value, a read-only register, an unmapped address
  apb_across_reset(1'b1, 0, 1'b1, REG_FRAME_CFG, 32'h3, 1'b1, '0, longint'(FLEN_512));
  apb_across_reset(1'b1, 2, 1'b1, REG_FRAME_CFG, 32'h3, 1'b1, '0, longint'(FLEN_512));
  apb_across_reset(1'b0, 2, 1'b1, REG_FRAME_CFG, 32'h3, 1'b1, '0, longint'(FLEN_512));
  apb_across_reset(1'b1, 1, 1'b1, REG_SYM_FRAMED, 32'h5, 1'b1, '0, 0);
  apb_across_reset(1'b0, 3, 1'b1, REG_SYM_FRAMED, 32'h5, 1'b1, '0, 0);
  apb_across_reset(1'b1, 1, 1'b0, PROBE_UNMAPPED, '0, 1'b1, '0);
  apb_across_reset(1'b0, 3, 1'b0, PROBE_UNMAPPED, '0, 1'b1, '0);
  apb_across_reset(1'b0, 1, 1'b1, PROBE_UNMAPPED, 32'h1, 1'b1, '0, -2);

  // Writes with access cycles in reset that take effect after it
  apb_across_reset(1'b1, 2, 1'b1, REG_RANGE_START, 32'd300);
  apb_across_reset(1'b0, 4, 1'b1, REG_IRQ_ENABLE, 32'h2A);
  apb_across_reset(1'b0, 2, 1'b1, REG_CTRL, CTRL_RUN_COMMIT);
  reg_read(REG_STATUS, value);
  if (!value[STATUS_COMMIT_PENDING] || value[STATUS_RUNNING])
    fail($sformatf(
         "CTRL = ENABLE | COMMIT cut by reset: expected STATUS.COMMIT_PENDING 1 and RUNNING 0 after it, seen STATUS %h",
         value
         ));

  // A run setting while the framer runs, waiting for a far frame start
  scene = standard_scene(81);
  scene.marker_offset = RUN_OFFSET;
  reg_write(REG_MARKER_OFFSET, 32'(RUN_OFFSET));
  reg_write(REG_FRAME_CFG, frame_cfg(128));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  markers_before = marker_count;
  fork
    u_radio.run(scene, 0, 0);
  join_none
  wait (marker_count > markers_before);
  repeat (100) @(posedge clk);
  reg_read(REG_STATUS, value);
  if (!value[STATUS_RUNNING])
    fail($sformatf("STATUS %h after ENABLE and a marker, so the case is not covered", value));
  reg_write(REG_MARKER_OFFSET, 32'h1250, 1'b1);
  reg_read(REG_MARKER_OFFSET, value);
  if (value != 32'(RUN_OFFSET))
    fail($sformatf("MARKER_OFFSET %0d after a refused write while running", value));
  apb_across_reset(1'b0, 3, 1'b1, REG_MARKER_OFFSET, 32'h1251);
  reg_read(REG_STATUS, value);
  if (value[STATUS_RUNNING] || !value[STATUS_IDLE])
    fail($sformatf("STATUS %h after reset", value));
  wait (!u_radio.busy);
  reg_read(REG_SYM_FRAMED, value);
  if (value != 0) fail($sformatf("%0d symbols framed after the reset", value));
  reg_read(REG_ID, value);
  if (value != ID_EXPECTED) fail($sformatf("ID %h after the resets", value));
endtask
