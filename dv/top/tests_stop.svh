// ABORT of the first frame of a run while channels 1 to 3 deliver nothing

localparam int STOP_M = 128;
localparam longint STOP_IDLE_LIMIT = 20_000;
localparam longint STOP_DRAIN_LIMIT = 200_000;
localparam int STOP_POLL_GAP = 50;

// Channels 1 to 3 stop this many beats before the marker beat. Channel 0 is
// then that many beats ahead at T, within the seven the ports take.
localparam int STOP_HOLD_LEAD = 4;

// A run started with ENABLE | COMMIT and MARKER_OFFSET = 0, so its first
// frame starts in cycle T in which channel 0 accepts the marker beat, while
// channels 1 to 3 hold TVALID low. An ABORT in T + delta (delta of 1 or
// more) lets the frame start and aborts it (Abort, errors and reset). The
// frame takes a context and a sequence number, its headers carry ABORTED
// and HEADERS_ONLY and count no symbol, ENABLE reads 0, and STATUS.IDLE
// reads 1 with no live context within STOP_IDLE_LIMIT cycles of the
// ABORT, all with the three channels still stalled. Their beats are then
// delivered late, and none of them may be framed.
task automatic stall_abort_case(int unsigned seed, longint delta);  /*verilator no_inline_task*/
  lh_scene scene;
  frame_rec aborted;
  frame_rec watch[$];
  longint first_index;
  longint t_pred;
  longint t_seen;
  longint done;
  longint since;
  logic [31:0] status;
  logic [31:0] value;
  logic slverr;
  bit idle;
  string what;
  int beats_before;

  scene = standard_scene(seed);
  scene.marker_offset = 0;
  what = $sformatf(
      "first frame of a run, channels 1 to 3 stalled from %0d beats before T, ABORT in %s",
      STOP_HOLD_LEAD,
      offset_text(
          delta
      )
  );
  aborted = expect_aborted(scene, STOP_M, 0);
  watch.push_back(aborted);

  // Setup
  pause_poller();
  reg_write(REG_IRQ_STATUS, 32'h3F);
  reg_write(REG_MARKER_OFFSET, 32'h0);
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(STOP_M));
  for (int c = 1; c < NUM_CH; c++)
    u_radio.hold_from[c] = longint'(u_radio.pre_beats) - longint'(STOP_HOLD_LEAD);
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  first_index  = longint'(ch0_cycle.size());
  beats_before = marker_beats_seen;
  fork
    u_radio.run(scene, 0, 0);
  join_none

  // The marker beat is the radio's beat pre_beats, and with no gaps and no
  // skew channel 0 takes one beat every five cycles
  while (longint'(ch0_cycle.size()) <= first_index) @(posedge clk);
  t_pred = ch0_cycle[first_index] + 5 * longint'(u_radio.pre_beats);
  apb_write_at(REG_CTRL, CTRL_ABORT_WRITE, t_pred + delta, done, slverr);
  if (slverr) fail($sformatf("%s: ABORT write got PSLVERR", what));
  wait (marker_beats_seen > beats_before);
  @(posedge clk);
  watch_last_samples(watch);
  t_seen = ch0_cycle[marker_beat];
  $display("cycle %0d: %s: T = cycle %0d, ABORT in cycle %0d", cycle, what, t_seen,
           abort_write_cycle);
  if (t_seen != t_pred || abort_write_cycle != t_seen + delta)
    fail($sformatf(
         "%s: ABORT landed in %s, so the case is not covered",
         what,
         offset_text(
             abort_write_cycle - t_seen
         )
         ));
  for (int c = 1; c < NUM_CH; c++)
    if (rx_beats[c] >= marker_beat)
      fail($sformatf(
           "%s: channel %0d delivered %0d beats, the marker beat is beat %0d, so the case is not covered",
           what,
           c,
           rx_beats[c],
           marker_beat
           ));

  // ENABLE cleared, block idle with no live context, channels still stalled
  reg_read(REG_CTRL, value);
  if (value[CTRL_ENABLE] || value[CTRL_ABORT])
    fail($sformatf("%s: expected CTRL.ENABLE 0 after the ABORT, seen CTRL %h", what, value));
  idle = 1'b0;
  do begin
    reg_read(REG_STATUS, status);
    idle = status[STATUS_IDLE];
    if (!idle) repeat (STOP_POLL_GAP) @(posedge clk);
  end while (!idle && cycle < abort_write_cycle + STOP_IDLE_LIMIT);
  $display("cycle %0d: %s: STATUS %h, %0d cycles after the ABORT", cycle, what, status,
           cycle - abort_write_cycle);
  if (!idle || status[STATUS_RUNNING] || status[STATUS_CTX_LIVE_LSB+:NUM_CTX] != '0)
    fail($sformatf(
         "%s: expected STATUS.IDLE 1, RUNNING 0 and CTX_LIVE 0 within %0d cycles of the ABORT, seen STATUS %h in cycle %0d",
         what,
         STOP_IDLE_LIMIT,
         status,
         cycle
         ));
  if (status[STATUS_COMMIT_PENDING])
    fail($sformatf("%s: the frame started, so the commit applies, seen STATUS %h", what, status));

  // Headers of the aborted frame and the release of its context
  since = cycle;
  while (!aborted.checked && cycle - since < ABORT_SETTLE) @(posedge clk);
  if (!aborted.map_done || !aborted.list_done)
    fail($sformatf(
         "%s: frame %0d has %s%s",
         what,
         aborted.seq,
         aborted.map_done ? "" : "no final map header ",
         aborted.list_done ? "" : "no final list header"
         ));
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_FRAME_DONE] || !value[IRQ_MAP_DONE])
    fail($sformatf(
         "%s: expected IRQ_STATUS.FRAME_DONE and MAP_DONE for the aborted frame, seen %h",
         what,
         value
         ));
  reg_read(REG_FRAME_SEQ, value);
  if (value != 32'(aborted.seq))
    fail($sformatf("%s: FRAME_SEQ %0d, expected %0d", what, value, aborted.seq));

  // The stalled beats arrive after the ABORT and are dropped
  for (int c = 1; c < NUM_CH; c++) u_radio.hold_from[c] = -1;
  since = cycle;
  while (u_radio.busy && cycle - since < STOP_DRAIN_LIMIT) @(posedge clk);
  if (u_radio.busy) begin
    fail($sformatf(
         "%s: the streams did not drain within %0d cycles of lifting the stall (beats taken %0d %0d %0d %0d)",
         what,
         STOP_DRAIN_LIMIT,
         rx_beats[0],
         rx_beats[1],
         rx_beats[2],
         rx_beats[3]
         ));
    $fatal(1, "TEST FAILED: %0d errors", errors);
  end
  repeat (100) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_IDLE])
    fail($sformatf("%s: STATUS %h after the stalled beats arrived", what, status));
  check_counters(0, 0, 0, 0);
  poll_enable = 1'b1;
endtask

// Both placements, then a run on aligned streams without a reset in between,
// which must complete its frame against the model
task automatic test_abort_stall();  /*verilator no_inline_task*/
  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  stall_abort_case(91, 1);
  stall_abort_case(92, 5);
  run_frames(standard_scene(93), '{STOP_M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(STOP_M, 0, 0, 0);
endtask
