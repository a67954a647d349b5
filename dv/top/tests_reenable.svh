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

// ENABLE is cleared during the frame, as every run does, and the reference of
// the last symbol is held until channel 0 has accepted the frame's last
// sample. Its packet then arrives while the framer has gone idle and the
// symbol is still on its way to the transforms. The symbol was framed and
// waits for its reference, so the packet must be kept and the frame is exact.
task automatic test_enable_last_ref();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  longint last_sample;

  start_block();
  scene = standard_scene(45);
  u_mapper_a.hold_from = M - 1;
  u_mapper_a.hold = 1'b1;
  fork
    run_frames(scene, '{M}, '{0}, 1'b0, 1'b0);
    begin
      wait (frames.size() > 0 && frames[0].marker_cycle >= 0);
      last_sample = first_useful_sample(scene, M - 1) + FFT_N - 1;
      wait_sample(last_sample);
      $display("cycle %0d: last sample accepted, last reference released", cycle);
      u_mapper_a.hold = 1'b0;
    end
  join
  u_mapper_a.hold_from = -1;
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(M, 0, 0, 0);
endtask
