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

// ENABLE set again around the release of the previous run's last context.
// Each run is one frame whose final headers (map, channel map and list) get
// no write response until all three are sent, so the context stays live
// with the framer idle. Memory then answers them back to back, the last in
// cycle B, and CTRL = ENABLE | COMMIT lands in B + offset, one offset per
// run. The next run is started by that write alone and must be exact.
localparam int RELEASE_M = 128;
localparam int RELEASE_FIRST = 1;
localparam int RELEASE_LAST = 5;
localparam longint RELEASE_LEAD = 60;
localparam longint HEADER_WAIT_LIMIT = 1_000_000;
localparam longint RELEASE_SETTLE = 20_000;

// A complete write of a final header that still waits for its response:
// the burst that carries the header's flags word with VALID set
function automatic bit final_header_waiting(logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] flags_addr);
  wr_burst b;
  int beat;
  for (int i = 0; i < b_waiting[id].size(); i++) begin
    b = b_waiting[id][i];
    if (flags_addr < b.addr || flags_addr > burst_end(b.addr, b.len)) continue;
    beat = int'((flags_addr - b.addr) / 16);
    if (b.data[beat][32*int'(flags_addr[3:2])]) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit final_headers_waiting(int ctx);
  return final_header_waiting(AXI_ID_MAP, map_header_addr(ctx) + 16) &&
      final_header_waiting(AXI_ID_MAP, chan_header_addr(ctx) + 16) &&
      final_header_waiting(AXI_ID_LIST, list_region(ctx) + 12);
endfunction

// Memory holds the header responses of a frame once its opening headers are
// answered, so that its rows and entries still go through
task automatic hold_final_headers(frame_rec f, output int ctx);  /*verilator no_inline_task*/
  longint since;

  ctx   = -1;
  since = cycle;
  while (ctx < 0) begin
    for (int k = 0; k < NUM_CTX; k++) begin
      if (ctx_state[k] == CTX_OPEN && chan_state[k] == CTX_OPEN && list_state[k] == CTX_OPEN &&
          ctx_opening[k][1] == 32'(f.seq) && chan_opening[k][1] == 32'(f.seq) &&
          list_opening[k][1] == 32'(f.seq))
        ctx = k;
    end
    if (ctx >= 0) break;
    if (f.map_done || f.chan_done || f.list_done || cycle - since > HEADER_WAIT_LIMIT) begin
      fail($sformatf("frame %0d: opening headers not all answered before a final one", f.seq));
      return;
    end
    @(posedge clk);
  end
  u_mem.add_hold_range(64'(map_header_addr(ctx)), 64'(map_header_addr(ctx) + MAP_HDR_BYTES));
  u_mem.add_hold_range(64'(chan_header_addr(ctx)), 64'(chan_header_addr(ctx) + CHMAP_HDR_BYTES));
  u_mem.add_hold_range(64'(list_region(ctx)), 64'(list_region(ctx) + LIST_HDR_BYTES));
endtask

// Wait until the three final headers are sent and unanswered, and return
// every write still waiting for its response, which must be held headers
// only, so that memory gives them one per cycle once released
task automatic wait_final_headers(frame_rec f, int ctx,
                                  output wr_burst held[$]);  /*verilator no_inline_task*/
  longint since;

  held.delete();
  since = cycle;
  forever begin
    if (final_headers_waiting(ctx)) break;
    if (cycle - since > HEADER_WAIT_LIMIT) begin
      fail($sformatf(
           "frame %0d: final headers not all sent within %0d cycles", f.seq, HEADER_WAIT_LIMIT));
      return;
    end
    @(posedge clk);
  end
  for (int id = 0; id < 4; id++)
    for (int i = 0; i < b_waiting[id].size(); i++) begin
      held.push_back(b_waiting[id][i]);
      held[$].b_cycle = -1;
      if (!u_mem.held(b_waiting[id][i].addr))
        fail($sformatf(
             "frame %0d: write %h with ID %0d waits beside the held headers",
             f.seq,
             b_waiting[id][i].addr,
             id
             ));
    end
  if (aw_waiting.size() != 0)
    fail($sformatf(
         "frame %0d: %0d bursts without all their data beside the held headers",
         f.seq,
         aw_waiting.size()
         ));
  $display("cycle %0d: frame %0d: framer idle, final headers of context %0d held, %0d writes",
           cycle, f.seq, ctx, held.size());
endtask

// Release the held responses and place CTRL = ENABLE | COMMIT in B + offset,
// then check the old frame's headers, CTRL, STATUS and the counters once
// the block is idle. The next run is left to the caller.
task automatic enable_at_release(int offset, frame_rec old, wr_burst held[$], int runs_done,
                                 inout int failed_cases);  /*verilator no_inline_task*/
  longint release_cycle;
  longint predicted;
  longint write_cycle;
  longint done;
  longint first_b;
  longint last_b;
  longint since;
  logic [31:0] value;
  logic slverr;
  int errors_before;
  string what;

  errors_before = errors;
  what = $sformatf("CTRL = ENABLE | COMMIT in B + %0d", offset);
  $display("cycle %0d: case %s", cycle, what);

  // Memory answers one held write per cycle from the edge after the release
  pause_poller();
  release_cycle = cycle + RELEASE_LEAD;
  predicted = release_cycle + longint'(held.size());
  write_cycle = predicted + longint'(offset);
  fork
    begin
      @(negedge clk);
      while (cycle < release_cycle) @(negedge clk);
      u_mem.clear_hold_ranges();
    end
    apb_write_at(REG_CTRL, CTRL_RUN_COMMIT, write_cycle, done, slverr);
  join

  // B from the responses seen on the port
  first_b = -1;
  last_b  = -1;
  foreach (held[i]) begin
    if (held[i].b_cycle < 0) continue;
    if (first_b < 0 || held[i].b_cycle < first_b) first_b = held[i].b_cycle;
    if (held[i].b_cycle > last_b) last_b = held[i].b_cycle;
  end
  $display("cycle %0d: %s: held responses in cycles %0d to %0d, CTRL write in cycle %0d", cycle,
           what, first_b, last_b, done);
  foreach (held[i])
    if (held[i].b_cycle < 0)
      fail($sformatf("%s: held write %h not answered by the CTRL write", what, held[i].addr));
  if (last_b != predicted || last_b - first_b != longint'(held.size()) - 1 ||
      done != last_b + longint'(offset))
    fail($sformatf(
         "%s: responses in cycles %0d to %0d, predicted up to %0d, CTRL write in B + %0d, so the case is not covered",
         what,
         first_b,
         last_b,
         predicted,
         done - last_b
         ));
  if (slverr) fail($sformatf("%s: CTRL write got PSLVERR", what));

  // ENABLE reads 1 from the write on, and COMMIT waits for a frame start
  reg_read(REG_CTRL, value);
  if (!value[CTRL_ENABLE] || !value[CTRL_COMMIT] || value[CTRL_ABORT])
    fail($sformatf(
         "%s: expected CTRL.ENABLE 1, COMMIT 1 and ABORT 0 after the write, seen CTRL %h",
         what,
         value
         ));

  // The old frame ended clean before the write, with nothing left to drop
  since = cycle;
  while (!old.checked && cycle - since < RELEASE_SETTLE) @(posedge clk);
  if (!old.checked)
    fail($sformatf(
         "%s: frame %0d not checked within %0d cycles of the release", what, old.seq, RELEASE_SETTLE
         ));
  else if ((old.map_words[4] & ~FLAG_OVERFLOW) != FLAG_VALID ||
           (old.chan_words[4] & ~FLAG_OVERFLOW) != FLAG_VALID ||
           (old.list_words[3] & ~FLAG_OVERFLOW) != FLAG_VALID || old.header_dropped != 0 ||
           old.chan_words[5] != 0)
    fail($sformatf(
         "%s: frame %0d expected flags VALID and no drop, seen map flags %h drops %0d, channel map flags %h drops %0d, list flags %h",
         what,
         old.seq,
         old.map_words[4],
         old.header_dropped,
         old.chan_words[4],
         old.chan_words[5],
         old.list_words[3]
         ));

  // Idle, enabled and waiting for a marker
  wait_frames_checked(DRAIN_LIMIT);
  reg_read(REG_STATUS, value);
  if (!value[STATUS_IDLE] || value[STATUS_RUNNING] || !value[STATUS_COMMIT_PENDING] ||
      value[STATUS_CTX_LIVE_LSB+:NUM_CTX] != '0)
    fail($sformatf(
         "%s: expected STATUS.IDLE 1, RUNNING 0, COMMIT_PENDING 1 and CTX_LIVE 0 before the next marker, seen STATUS %h",
         what,
         value
         ));
  reg_read(REG_CTRL, value);
  if (!value[CTRL_ENABLE] || !value[CTRL_COMMIT])
    fail($sformatf(
         "%s: expected CTRL.ENABLE 1 and COMMIT 1 before the next marker, seen CTRL %h", what, value
         ));
  check_counters(runs_done * RELEASE_M, 0, 0, 0);

  if (errors != errors_before) failed_cases++;
  if (errors == errors_before) $display("cycle %0d: case %s: passed", cycle, what);
  else $display("cycle %0d: case %s: FAILED", cycle, what);
endtask

// One run per offset from RELEASE_FIRST to RELEASE_LAST, each started by the
// write placed against the run before, and a last run that is not held
task automatic test_enable_release();  /*verilator no_inline_task*/
  frame_rec old;
  wr_burst held[$];
  int ctx;
  int runs;
  int failed_cases;

  if (!CFAR_EN || !MAP_EXPORT_EN) begin
    fail("the held headers need a build with the detector and the map export");
    return;
  end
  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  u_mem.set_latency(1, 2);
  u_mem.set_ready(100, 100, 100);
  u_mem.set_valid(100, 100);
  model_chan_en = 1'b1;
  cfg_extra |= CFG_CHAN_EN;

  run_frames(standard_scene(61), '{RELEASE_M}, '{0}, 1'b0, 1'b0);
  runs = 1;
  failed_cases = 0;
  for (int offset = RELEASE_FIRST; offset <= RELEASE_LAST; offset++) begin
    old = frames[$];
    hold_final_headers(old, ctx);
    if (ctx < 0) break;
    wait_final_headers(old, ctx, held);
    if (held.size() == 0) break;
    enable_at_release(offset, old, held, runs, failed_cases);
    run_frames(standard_scene(61 + offset), '{RELEASE_M}, '{0}, 1'b0, 1'b0, 0, 1'b0, 1'b1);
    runs++;
  end
  u_mem.clear_hold_ranges();
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(runs * RELEASE_M, 0, 0, 0);
  report_cases(failed_cases, RELEASE_LAST - RELEASE_FIRST + 1);
endtask
