// ENABLE set again while symbols of the previous run wait for their references

// Frame 0 of a run stalls on the references of its last two symbols, ENABLE
// is cleared during the frame and set again once the framer is idle with both
// symbols still waiting. Setting ENABLE must drop them as an ABORT while idle
// would, before their references arrive, so the old frame's header counts two
// drops without ABORTED. The held references then reach a block that is
// already enabled for the next run and must be discarded, and the next run's
// frame 0 pairs with its own references only.
localparam longint DROP_SETTLE = 5000;

task automatic test_reenable_pending();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  frame_rec old_frame;
  logic [31:0] value;
  longint last_sample;
  longint enable_cycle;
  longint since;

  start_block();
  scene = standard_scene(43);
  u_mapper_a.hold_from = M - 2;
  u_mapper_a.hold = 1'b1;
  model_drops = '{M - 2, M - 1};
  fork
    run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
    begin
      wait (frames.size() > 0 && frames[0].marker_cycle >= 0);
      old_frame = frames[0];
      last_sample = first_useful_sample(scene, M - 1) + FFT_N - 1;
      wait_sample(last_sample);
      repeat (6000) @(posedge clk);
      pause_poller();
      reg_read(REG_CTRL, value);
      if (value[CTRL_ENABLE]) fail($sformatf("CTRL %h: ENABLE still set after the run", value));
      reg_read(REG_STATUS, value);
      $display("cycle %0d: frame 0 waits for two references, STATUS %h", cycle, value);
      if (value[STATUS_RUNNING] || value[STATUS_IDLE] || value[STATUS_CTX_LIVE_LSB+:NUM_CTX] == 0)
        fail($sformatf("STATUS %h with the framer idle and frame 0 waiting", value));

      reg_write(REG_CTRL, CTRL_RUN);
      enable_cycle = cycle;
      $display("cycle %0d: ENABLE set with two symbols waiting", enable_cycle);
      reg_read(REG_CTRL, value);
      if (!value[CTRL_ENABLE] || value[CTRL_ABORT])
        fail($sformatf("CTRL %h after ENABLE was set again", value));
      reg_read(REG_STATUS, value);
      if (value[STATUS_RUNNING]) fail($sformatf("STATUS %h: framer runs with no marker", value));
      poll_enable = 1'b1;

      // The drops come from the ENABLE alone, with the references still held
      since = cycle;
      do begin
        reg_read(REG_SYM_DROPPED, value);
        if (value == 2 || cycle - since > DROP_SETTLE) break;
        repeat (100) @(posedge clk);
      end while (1);
      $display("cycle %0d: SYM_DROPPED %0d after ENABLE", cycle, value);
      if (value != 2) fail($sformatf("SYM_DROPPED %0d after ENABLE, expected 2", value));
      u_mapper_a.hold = 1'b0;
    end
  join
  model_drops.delete();
  u_mapper_a.hold_from = -1;
  wait_frames_checked(DRAIN_LIMIT);
  if (old_frame.header_dropped != 2)
    fail($sformatf("frame %0d header counts %0d drops, expected 2", old_frame.seq,
                   old_frame.header_dropped));
  check_counters(M, 2, 0, 0);

  // The next run, with the stale references already sent
  run_frames(standard_scene(44), '{M}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(2 * M, 2, 0, 0);
endtask

// ENABLE is cleared during the frame, as every run does, so the framer goes
// idle after the frame's last sample while that symbol is still on its way to
// the transforms. The last reference of the run is held until every channel
// has taken the beat with the frame's last sample, and then released a set
// number of cycles later. One run is made for each delay from +delay_from to
// +delay_to, so that the packets sweep the cycles after the frame end. The
// last symbol was framed and waits for its reference, so every packet must be
// kept and every frame is exact with no drop.
task automatic test_enable_last_ref();  /*verilator no_inline_task*/
  localparam int M = 128;
  int delay_from;
  int delay_to;
  int runs;
  int beats_before;
  lh_scene scene;
  longint last_sample;
  longint complete_cycle;
  longint arrival;
  longint latency;
  longint first_latency;
  bit short_before_last;
  int drops_per_run;

  if (!$value$plusargs("delay_from=%d", delay_from)) delay_from = 0;
  if (!$value$plusargs("delay_to=%d", delay_to)) delay_to = delay_from;
  short_before_last = $test$plusargs("short_before_last");
  start_block();

  // The held packet must leave a fixed time after its release
  u_mapper_a.stall_percent = 0;

  // With +short_before_last the packet of symbol M - 2 ends a beat early, so
  // that symbol is dropped and the transforms have nothing left to do when the
  // frame ends. Otherwise they may still be busy with symbol M - 2 then.
  drops_per_run = short_before_last ? 1 : 0;

  runs = 0;
  for (int delay = delay_from; delay <= delay_to; delay++) begin
    scene = standard_scene(45 + delay);
    u_mapper_a.hold_from = M - 1;
    u_mapper_a.hold = 1'b1;
    beats_before = marker_beats_seen;
    complete_cycle = -1;
    if (short_before_last) begin
      u_mapper_a.short_symbols = '{M - 2};
      model_drops = '{M - 2};
    end
    fork
      run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
      begin
        // One more edge, so that the joined beats of the last run are gone
        wait (marker_beats_seen > beats_before);
        @(posedge clk);
        last_sample = first_useful_sample(scene, M - 1) + FFT_N - 1;
        wait_sample(last_sample);
        complete_cycle = sample_cycle(last_sample);
        repeat (delay) @(posedge clk);
        u_mapper_a.hold = 1'b0;
      end
    join
    u_mapper_a.hold_from = -1;
    u_mapper_a.short_symbols.delete();
    model_drops.delete();
    runs++;
    wait_frames_checked(DRAIN_LIMIT);
    check_counters(runs * M, runs * drops_per_run, 0, runs * drops_per_run);

    // Where the last packet met the port
    if (ref_first_cycle.size() != M) begin
      fail($sformatf("%0d reference packets in the run, expected %0d", ref_first_cycle.size(), M));
      continue;
    end
    arrival = ref_first_cycle[M-1];
    latency = arrival - complete_cycle - delay;
    $display("cycle %0d: delay %0d, last sample on every channel at %0d, last reference at +%0d",
             cycle, delay, complete_cycle, arrival - complete_cycle);
    if (delay == delay_from) first_latency = latency;
    else if (latency != first_latency)
      fail($sformatf("last reference %0d cycles after its release, %0d in the first run", latency,
                     first_latency));
  end
endtask
